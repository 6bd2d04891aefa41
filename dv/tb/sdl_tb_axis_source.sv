// Random AXI4-Stream packet source for one VC.
module sdl_tb_axis_source #(
    parameter type axis_req_t = sdl_pkg::sdl_axis32_req_t,
    parameter type axis_rsp_t = sdl_pkg::sdl_axis_rsp_t,
    parameter int unsigned SALT = 0
) (
    input logic clk,
    output axis_req_t req,
    input axis_rsp_t rsp,
    // settings
    input int unsigned seed,
    input bit enable,  // finishes the packet in progress when cleared
    input int unsigned min_bytes,
    input int unsigned max_bytes,
    input int unsigned gap_percent,  // chance of an idle cycle before a beat
    input int unsigned tuser_percent,  // packets ending with tuser
    input int unsigned empty_last_percent,  // whole-beat packets ending on an empty tlast beat
    // status
    output int unsigned packets_done,
    output bit busy
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned BEAT_BYTES = $bits(req.tkeep);

  sdl_tb_rand rng;
  int unsigned bytes_left = 0;
  bit empty_last = 0;
  bit errored_end = 0;
  bit offering = 0;

  initial begin
    req = '0;
    packets_done = 0;
    busy = 0;
  end

  always @(posedge clk) begin
    axis_req_t   beat;
    int unsigned count;
    if (rng == null) rng = new(seed, 32'h5A0C_0000 + SALT);

    // beat taken
    if (offering && req.tvalid && rsp.tready) begin
      offering = 0;
      if (req.tlast) begin
        busy = 0;
        packets_done <= packets_done + 1;
      end
    end

    // next beat
    if (!offering) begin
      if (!busy && enable) begin
        bytes_left = rng.range(min_bytes, max_bytes);
        empty_last = bytes_left % BEAT_BYTES == 0 && rng.percent(empty_last_percent);
        errored_end = rng.percent(tuser_percent);
        busy = 1;
      end
      if (busy && !rng.percent(gap_percent)) begin
        beat = '0;
        beat.tvalid = 1'b1;
        count = bytes_left < BEAT_BYTES ? bytes_left : BEAT_BYTES;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (i < count) begin
            beat.tdata[8*i+:8] = 8'(rng.next());
            beat.tkeep[i] = 1'b1;
          end
        end
        bytes_left -= count;
        if (bytes_left == 0) begin
          if (empty_last && count != 0) begin
            empty_last = 0;
          end else begin
            beat.tlast = 1'b1;
            beat.tuser = errored_end;
          end
        end
        if (!beat.tlast) beat.tuser = rng.percent(tuser_percent);
        req <= beat;
        offering = 1;
      end else begin
        req.tvalid <= 1'b0;
      end
    end
  end

endmodule
