// Per-lane deskew FIFO with its head word held at the RAM output.
module sdl_mlane_deskew #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 41,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned PTR_W   = ADDR_W + 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 2)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [LEVEL_W-1:0] level,       // words held, head included
    output logic               overflow     // push dropped, FIFO full
);

  // POINTERS
  // The head word sits in the RAM read register, so the RAM itself holds DEPTH words
  // behind it and a word written in cycle t is at the head in cycle t + 2.
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] stored;
  logic             full;
  logic             write;
  logic             read;

  assign stored   = write_ptr - read_ptr;
  assign full     = stored == PTR_W'(DEPTH);
  assign write    = push && !full && !flush;
  assign read     = (stored != '0) && (!head_valid || pop) && !flush;
  assign overflow = push && full && !flush;
  assign level    = LEVEL_W'(stored) + LEVEL_W'(head_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      head_valid <= 1'b0;
    end else if (flush) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      head_valid <= 1'b0;
    end else begin
      write_ptr  <= write_ptr + PTR_W'(write);
      read_ptr   <= read_ptr + PTR_W'(read);
      head_valid <= read || (head_valid && !pop);
    end
  end

  // STORAGE
  sdl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(write_ptr[ADDR_W-1:0]),
      .wdata(push_data),
      .re   (read),
      .raddr(read_ptr[ADDR_W-1:0]),
      .rdata(head_data)
  );

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid || flush)
  else $error("sdl_mlane_deskew: pop of an empty FIFO");

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stored) <= DEPTH)
  else $error("sdl_mlane_deskew: pointer distance beyond depth");

  a_depth_pow2 :
  assert property (@(posedge clk) DEPTH == 2 ** ADDR_W)
  else $error("sdl_mlane_deskew: depth must be a power of two");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
