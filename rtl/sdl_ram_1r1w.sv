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

  // MACRO CHOICE
  // The tiling with the least placed area, 2 um halo on every side included, is chosen from
  // the platform's register file macros. It replaces flip-flops when it is smaller than the
  // array would be in flip-flops at 0.8 um2 per bit, which is what the flip-flop holding
  // buffer of sdl_rrx took with its write steering and read multiplexer. Arrays over
  // MAX_FLOP_BITS always map, because the flow refuses them as flip-flops.
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam longint unsigned FLOP_NM2_PER_BIT = 800_000;
  localparam int unsigned NUM_MACROS = 3;
  localparam longint unsigned HALO_NM = 2000;
  localparam longint unsigned DEPTH_L = 64'(DEPTH);
  localparam longint unsigned WIDTH_L = 64'(WIDTH);

  typedef struct packed {
    longint unsigned depth;
    longint unsigned width;
    longint unsigned size_x_nm;
    longint unsigned size_y_nm;
  } macro_t;

  localparam macro_t MACROS[NUM_MACROS] = '{
      '{32, 46, 6080, 16800},  // fakeregfile_32x46
      '{64, 64, 8360, 28000},  // fakeregfile_64x64
      '{128, 64, 8360, 33600}  // fakeregfile_128x64
  };

  function automatic longint unsigned tiling_cost(input macro_t macro);
    return ((DEPTH_L + macro.depth - 1) / macro.depth) * ((WIDTH_L + macro.width - 1) / macro.width)
         * (macro.size_x_nm + 2 * HALO_NM) * (macro.size_y_nm + 2 * HALO_NM);
  endfunction

  function automatic int unsigned pick_macro();
    longint unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      if (tiling_cost(MACROS[m]) < best_cost) begin
        best_cost = tiling_cost(MACROS[m]);
        best = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam bit MAPPED = (DEPTH * WIDTH > MAX_FLOP_BITS) || (tiling_cost(
      MACROS[MACRO]
  ) < DEPTH_L * WIDTH_L * FLOP_NM2_PER_BIT);

`ifdef SYNTHESIS
  if (MAPPED) begin : g_macro
    localparam int unsigned TILE_DEPTH = 32'(MACROS[MACRO].depth);
    localparam int unsigned TILE_WIDTH = 32'(MACROS[MACRO].width);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;  // row of the last read
    logic [COLS*TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [WIDTH-1:0] macro_rdata;
    logic read_q;  // a read was issued in the previous cycle
    logic [WIDTH-1:0] held_q;  // data of the last read

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];
      assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_waddr = TILE_ADDR_W'(waddr);
      assign tile_raddr = TILE_ADDR_W'(raddr);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign tile_wdata = (COLS * TILE_WIDTH)'(wdata);

    // READ DATA HOLD
    // The macro output is taken only in the cycle after a read and is held here after that,
    // so the output behaves like the flip-flop model and callers may keep the head word in
    // it. read_q has no reset because it follows re, which is defined from the first clock
    // of reset on.
    always_ff @(posedge clk) begin
      read_q <= re;
      if (re) begin
        read_row_q <= read_row;
      end
      if (read_q) begin
        held_q <= macro_rdata;
      end
    end

    assign macro_rdata = tile_rdata[read_row_q][WIDTH-1:0];
    assign rdata = read_q ? macro_rdata : held_q;

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic write_select;
        logic read_select;

        assign write_select = we && (write_row == ROW_W'(r));
        assign read_select  = re && (read_row == ROW_W'(r));

        case (MACRO)
          0: begin : g_tile
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_tile
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_tile
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

  end else begin : g_flops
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
  end
`else
  // BEHAVIORAL MODEL
  // A read of the address written in the same cycle returns the old data.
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

`endif

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // Only a depth that is not a power of two can be overrun.
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_waddr_range :
    assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH)
    else $error("sdl_ram_1r1w: write address out of range");

    a_raddr_range :
    assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH)
    else $error("sdl_ram_1r1w: read address out of range");
  end

  // The register file macros leave a read of the address being written undefined, so an
  // array that maps to them must never do one.
  if (MAPPED) begin : g_mapped
    a_no_read_during_write :
    assert property (@(posedge clk) we && re |-> waddr != raddr)
    else $error("sdl_ram_1r1w: read of the address being written, undefined in the macro");
  end
`endif
`endif

endmodule
