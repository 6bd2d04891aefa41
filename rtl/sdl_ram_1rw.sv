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

`ifdef SYNTHESIS
  // MACRO MAPPING
  // Arrays over MAX_FLOP_BITS are tiled from the platform's one-port macros, choosing the
  // tiling with the least placed area including the 2 um halo on every side. The macro output
  // is valid only in the cycle after a read, which is all the callers use.
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned NUM_MACROS = 15;
  localparam int unsigned HALO_NM = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } macro_t;

  localparam macro_t MACROS[NUM_MACROS] = '{
      '{64, 21, 5510, 11200},  // fakeram7_64x21
      '{64, 25, 13110, 6000},  // fakeram7_64x25
      '{64, 28, 14630, 6000},  // fakeram7_64x28
      '{128, 64, 16720, 21600},  // fakeram7_128x64
      '{256, 32, 8360, 42000},  // fakeram7_256x32
      '{256, 34, 8930, 42000},  // fakeram7_256x34
      '{64, 256, 33250, 46800},  // fakeram7_64x256
      '{256, 256, 33250, 84000},  // fakeram7_256x256
      '{2048, 39, 20330, 166600},  // fakeram7_2048x39
      '{32, 46, 6080, 11200},  // fakeram_32x46
      '{64, 20, 5320, 11200},  // fakeram_64x20
      '{64, 22, 5890, 11200},  // fakeram_64x22
      '{256, 64, 16720, 42000},  // fakeram_256x64
      '{256, 128, 16720, 84000},  // fakeram_256x128
      '{512, 8, 4180, 42000}  // fakeram_512x8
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

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;  // row of the last read, selects rdata
    logic [COLS*TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row = '0;
    end

    assign tile_wdata = (COLS * TILE_WIDTH)'(wdata);

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = tile_rdata[read_row_q][WIDTH-1:0];

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic select;

        assign select = en && (row == ROW_W'(r));

        case (MACRO)
          0: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          3: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          4: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          5: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          6: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          7: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          8: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          9: begin : g_tile
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          10: begin : g_tile
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          11: begin : g_tile
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          12: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          13: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          14: begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

  end else begin : g_flops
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
  end
`else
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

`endif

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // Only a depth that is not a power of two can be overrun.
  if (DEPTH != 2 ** ADDR_W) begin : g_range

    a_addr_range :
    assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
    else $error("sdl_ram_1rw: address out of range");
  end
`endif
`endif

endmodule
