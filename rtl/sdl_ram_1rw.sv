// Single-port RAM wrapper: one read or one write per cycle, read data one cycle later.
module sdl_ram_1rw #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // BEHAVIORAL MODEL
  // Synthesis maps this array to a fakeram macro; the contents are not reset.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`ifndef SYNTHESIS
  // Only a depth that is not a power of two can be overrun.
  if (DEPTH != 2 ** ADDR_W) begin : g_range

    a_addr_range :
    assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
    else $error("sdl_ram_1rw: address out of range");
  end
`endif

endmodule
