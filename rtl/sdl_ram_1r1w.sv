// Two-port RAM wrapper: one write port and one read port, read data one cycle later.
module sdl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // BEHAVIORAL MODEL
  // Small instances stay flip-flops; large ones map to fakeregfile macros. A read of the
  // address written in the same cycle returns the old data.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

`ifndef SYNTHESIS
  // Only a depth that is not a power of two can be overrun.
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_waddr_range :
    assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH)
    else $error("sdl_ram_1r1w: write address out of range");

    a_raddr_range :
    assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH)
    else $error("sdl_ram_1r1w: read address out of range");
  end
`endif

endmodule
