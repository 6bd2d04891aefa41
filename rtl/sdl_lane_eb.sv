// Lane elastic buffer from rx_clk to clk with CC deletion and insertion.
module sdl_lane_eb
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    // write side
    input  logic               wr_clk,
    input  logic               wr_rst_n,
    input  logic               wr_valid,
    input  sdl_lane_rx_entry_t wr_entry,
    // read side
    input  logic               rd_clk,
    input  logic               rd_rst_n,
    input  logic               deliver,     // pass words on to rd_deliver
    output logic               rd_seen,     // an entry left the buffer, CC included
    output logic               rd_valid,    // a word other than CC left the buffer
    output logic               rd_deliver,  // rd_valid while deliver was set
    output logic               rd_err,
    output sdl_lane_rx_entry_t rd_entry
);

  localparam int unsigned ADDR_W = EB_PTR_W - 1;

  function automatic logic [EB_PTR_W-1:0] to_gray(input logic [EB_PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [EB_PTR_W-1:0] from_gray(input logic [EB_PTR_W-1:0] value);
    logic [EB_PTR_W-1:0] result;
    result[EB_PTR_W-1] = value[EB_PTR_W-1];
    for (int i = EB_PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // WRITE SIDE
  logic [EB_PTR_W-1:0] rptr_q;
  logic [EB_PTR_W-1:0] rptr_gray_q;
  logic [EB_PTR_W-1:0] wptr_q;
  logic [EB_PTR_W-1:0] wptr_gray_q;
  logic [EB_PTR_W-1:0] rptr_gray_wr;
  logic [EB_PTR_W-1:0] wr_fill;
  logic wr_drop_cc;
  logic wr_full;
  logic wr_fire;

  sdl_sync #(
      .WIDTH(EB_PTR_W)
  ) u_rptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rptr_gray_q),
      .q    (rptr_gray_wr)
  );

  assign wr_fill = wptr_q - from_gray(rptr_gray_wr);
  assign wr_drop_cc = wr_entry.cc && (wr_fill > EB_PTR_W'(EB_HIGH_MARK));
  assign wr_full = wr_fill >= EB_PTR_W'(EB_WORDS);
  assign wr_fire = wr_valid && !wr_drop_cc && !wr_full;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wptr_q      <= '0;
      wptr_gray_q <= '0;
    end else if (wr_fire) begin
      wptr_q      <= wptr_q + 1'b1;
      wptr_gray_q <= to_gray(wptr_q + 1'b1);
    end
  end

  // READ SIDE
  // One entry every other cycle at most. An empty buffer reads nothing, which is the CC
  // insertion, and a CC entry is consumed without being passed on.
  logic [EB_PTR_W-1:0] wptr_gray_rd;
  logic [EB_PTR_W-1:0] rd_fill;
  logic rd_fire;

  sdl_sync #(
      .WIDTH(EB_PTR_W)
  ) u_wptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wptr_gray_q),
      .q    (wptr_gray_rd)
  );

  // STORAGE
  // Written on wr_clk and read on rd_clk. An entry is read only after its write pointer
  // update has passed the synchronizer, so it has been stable for two rd_clk edges.
  sdl_lane_rx_entry_t rd_head;

  sdl_ram_2clk #(
      .DEPTH(EB_WORDS),
      .WIDTH($bits(sdl_lane_rx_entry_t))
  ) u_storage (
      .wclk (wr_clk),
      .we   (wr_fire),
      .waddr(wptr_q[ADDR_W-1:0]),
      .wdata(wr_entry),
      .raddr(rptr_q[ADDR_W-1:0]),
      .rdata(rd_head)
  );

  assign rd_fill = from_gray(wptr_gray_rd) - rptr_q;
  assign rd_fire = (rd_fill >= EB_PTR_W'(EB_LOW_MARK)) && !rd_seen;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rptr_q      <= '0;
      rptr_gray_q <= '0;
      rd_seen     <= 1'b0;
      rd_valid    <= 1'b0;
      rd_deliver  <= 1'b0;
      rd_err      <= 1'b0;
      rd_entry    <= '0;
    end else begin
      rd_seen    <= rd_fire;
      rd_valid   <= rd_fire && !rd_head.cc;
      rd_deliver <= rd_fire && !rd_head.cc && deliver;
      if (rd_fire) begin
        rptr_q      <= rptr_q + 1'b1;
        rptr_gray_q <= to_gray(rptr_q + 1'b1);
        rd_entry    <= rd_head;
        rd_err      <= rd_head.code_err || rd_head.disp_err;
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_valid && !wr_drop_cc |-> !wr_full)
  else $error("sdl_lane_eb: word lost to a full buffer");

  a_write_fill_legal :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_fill <= EB_PTR_W'(EB_WORDS))
  else $error("sdl_lane_eb: write side fill out of range");

  a_read_fill_legal :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_fill <= EB_PTR_W'(EB_WORDS))
  else $error("sdl_lane_eb: read side fill out of range");

  a_one_in_two :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_seen |=> !rd_seen)
  else $error("sdl_lane_eb: two reads in a row");

  a_no_cc_out :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid |-> !rd_entry.cc)
  else $error("sdl_lane_eb: CC passed on");

  a_deliver_valid :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_deliver |-> rd_valid)
  else $error("sdl_lane_eb: delivered word without a read");
`endif
`endif

endmodule
