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

`ifdef SYNTHESIS
  // MACRO MAPPING
  // Arrays over MAX_FLOP_BITS are tiled from the platform's register file macros, choosing
  // the tiling with the least placed area including the 2 um halo on every side. The macro
  // output is valid only in the cycle after a read. The macros do not specify a read of the
  // address written in the same cycle, so a caller mapped here must not rely on old data.
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned HALO_NM = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } macro_t;

  localparam macro_t MACROS[NUM_MACROS] = '{
      '{32, 46, 6080, 16800},  // fakeregfile_32x46
      '{64, 64, 8360, 28000},  // fakeregfile_64x64
      '{128, 64, 8360, 33600}  // fakeregfile_128x64
  };

  function automatic int unsigned pick_macro();
    longint unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      longint unsigned tiles;
      longint unsigned cost;
      tiles = longint'((DEPTH + MACROS[m].depth - 1) / MACROS[m].depth)
            * longint'((WIDTH + MACROS[m].width - 1) / MACROS[m].width);
      cost  = tiles * longint'(MACROS[m].size_x_nm + 2 * HALO_NM)
            * longint'(MACROS[m].size_y_nm + 2 * HALO_NM);
      if (cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_macro
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACROS[MACRO].depth;
    localparam int unsigned TILE_WIDTH = MACROS[MACRO].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;  // row of the last read, selects rdata
    logic [COLS*TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;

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

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = tile_rdata[read_row_q][WIDTH-1:0];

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

`endif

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
