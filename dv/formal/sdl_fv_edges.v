// Rising edges of two free clocks, seen on the proof's global step.
module sdl_fv_edges (
    input  wr_clk,
    input  rd_clk,
    output wr_rise,
    output rd_rise
);

  reg wr_last = 1'b1;
  reg rd_last = 1'b1;

  always @($global_clock) begin
    wr_last <= wr_clk;
    rd_last <= rd_clk;
  end

  assign wr_rise = wr_clk && !wr_last;
  assign rd_rise = rd_clk && !rd_last;

endmodule
