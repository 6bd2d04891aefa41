// Checks the RAM wrappers as mapped for synthesis against a reference array.
module tb_ram_wrappers;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned errors;
  int unsigned reads;

  always #5 clk = !clk;

  // CONFIGURATIONS
  // The sizes of every mapped array in both builds, one flip-flop array of each kind, and
  // tilings with several rows and columns.
  ram_check_1r1w #(16, 41, 1) u_deskew (.*);
  ram_check_1r1w #(40, 36, 2) u_hold_large (.*);
  ram_check_1r1w #(72, 36, 3) u_hold_small (.*);
  ram_check_1r1w #(64, 19, 4) u_desc (.*);
  ram_check_1r1w #(64, 10, 5) u_base (.*);
  ram_check_1r1w #(64, 7, 6) u_len (.*);
  ram_check_1r1w #(300, 100, 7) u_tiled_1r1w (.*);
  ram_check_1r1w #(128, 72, 8) u_tx_large (.*);
  ram_check_1rw #(128, 144, 9) u_rx_large (.*);
  ram_check_1rw #(512, 72, 10) u_retry_large (.*);
  ram_check_1rw #(64, 72, 11) u_tx_small (.*);
  ram_check_1rw #(128, 72, 12) u_rx_small (.*);
  ram_check_1rw #(256, 36, 13) u_retry_small (.*);
  ram_check_1rw #(16, 16, 14) u_flops_1rw (.*);

  // RESULT
  initial begin
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    @(posedge clk);
    errors = u_deskew.errors + u_hold_large.errors + u_hold_small.errors + u_desc.errors
           + u_base.errors + u_len.errors + u_tiled_1r1w.errors + u_tx_large.errors
           + u_rx_large.errors + u_retry_large.errors + u_tx_small.errors + u_rx_small.errors
           + u_retry_small.errors + u_flops_1rw.errors;
    reads = u_deskew.reads + u_hold_large.reads + u_hold_small.reads + u_desc.reads
          + u_base.reads + u_len.reads + u_tiled_1r1w.reads + u_tx_large.reads
          + u_rx_large.reads + u_retry_large.reads + u_tx_small.reads + u_rx_small.reads
          + u_retry_small.reads + u_flops_1rw.reads;
    if (!u_deskew.u_ram.MAPPED || !u_hold_large.u_ram.MAPPED || !u_hold_small.u_ram.MAPPED
        || !u_desc.u_ram.MAPPED || !u_base.u_ram.MAPPED || u_len.u_ram.MAPPED
        || !u_tx_large.u_ram.MAPPED) begin
      $display("FAIL ram_wrappers: mapping differs from the arrays it stands for");
    end else if (errors != 0 || u_deskew.reads == 0 || u_tx_large.reads == 0) begin
      $display("FAIL ram_wrappers: %0d mismatches in %0d checked reads", errors, reads);
    end else begin
      $display("PASS ram_wrappers: %0d checked reads", reads);
    end
    $finish;
  end

endmodule

// Random writes and reads on one sdl_ram_1r1w. The output must show the data of the last
// read in every later cycle, as in the flip-flop model.
module ram_check_1r1w #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned SEED   = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic run
);

  logic we;
  logic re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic checking = 1'b0;
  int unsigned filled = 0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  sdl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // STIMULUS
  // Every address is written once before the first read. A read never meets a write of the
  // same address, which the wrapper forbids.
  initial begin
    void'($urandom(SEED));
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
  end

  always @(negedge clk) begin
    if (!run) begin
      we <= 1'b0;
      re <= 1'b0;
    end else if (filled < DEPTH) begin
      we <= 1'b1;
      re <= 1'b0;
      waddr <= ADDR_W'(filled);
      for (int b = 0; b < WIDTH; b++) wdata[b] <= 1'($urandom);
      filled <= filled + 1;
    end else begin
      logic [ADDR_W-1:0] write_at;
      logic [ADDR_W-1:0] read_at;
      write_at = ADDR_W'($urandom % DEPTH);
      read_at  = ADDR_W'($urandom % DEPTH);
      we <= ($urandom % 2) == 0;
      re <= ($urandom % 3) == 0 && read_at != write_at;
      waddr <= write_at;
      raddr <= read_at;
      for (int b = 0; b < WIDTH; b++) wdata[b] <= 1'($urandom);
    end
  end

  // REFERENCE
  always @(posedge clk) begin
    if (re) begin
      expected <= reference[raddr];
      checking <= 1'b1;
    end
    if (we) begin
      reference[waddr] <= wdata;
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      reads++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 5) begin
          $display("%m: read data %h, expected %h", rdata, expected);
        end
      end
    end
  end

endmodule

// Random writes and reads on one sdl_ram_1rw. Read data is checked in the cycle after the
// read only, which is all the wrapper promises.
module ram_check_1rw #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned SEED   = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic run
);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic checking = 1'b0;
  int unsigned filled = 0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  sdl_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // STIMULUS
  initial begin
    void'($urandom(SEED));
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  always @(negedge clk) begin
    if (!run) begin
      en <= 1'b0;
      we <= 1'b0;
    end else if (filled < DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      addr <= ADDR_W'(filled);
      for (int b = 0; b < WIDTH; b++) wdata[b] <= 1'($urandom);
      filled <= filled + 1;
    end else begin
      en   <= ($urandom % 4) != 0;
      we   <= ($urandom % 2) == 0;
      addr <= ADDR_W'($urandom % DEPTH);
      for (int b = 0; b < WIDTH; b++) wdata[b] <= 1'($urandom);
    end
  end

  // REFERENCE
  always @(posedge clk) begin
    checking <= en && !we;
    if (en && !we) begin
      expected <= reference[addr];
    end
    if (en && we) begin
      reference[addr] <= wdata;
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      reads++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 5) begin
          $display("%m: read data %h, expected %h", rdata, expected);
        end
      end
    end
  end

endmodule
