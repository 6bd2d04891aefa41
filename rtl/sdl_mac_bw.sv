// Bandwidth credit counters with over-use and under-use flags.
module sdl_mac_bw
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NV = CFG.num_vcs,
    localparam sdl_mac_ctrl_t CTRL_SHAPE = '0,
    localparam int unsigned BW_W = $bits(CTRL_SHAPE.bw_max[0])
) (
    input logic clk,
    input logic rst_n,
    input sdl_vc_words_t frame_done,
    // verilator lint_off UNUSEDSIGNAL
    input sdl_mac_ctrl_t ctrl,  // slot and priority fields are used elsewhere
    // verilator lint_on UNUSEDSIGNAL
    output logic [NV-1:0][BW_W-1:0] bandwidth,  // two's complement
    output logic [NV-1:0] ev_overuse,
    output logic [NV-1:0] ev_underuse
);

  localparam int unsigned RES_W = $bits(ctrl.reservation[0]);
  localparam int unsigned TIME_W = $bits(ctrl.under_time[0]);
  localparam int unsigned SHARE_SHIFT = 8;  // reservations are in 1/256 of the link
  localparam int unsigned DELTA_W = RES_W + LEN_W + 2;
  localparam int unsigned SUM_W = BW_W + 2;

  // STAGE 1: PER-VC CHANGE
  // Every VC gains its reservation per word sent, and the sender also loses one full link
  // share per word.
  logic [NV-1:0][DELTA_W-1:0] delta_q;
  logic                       delta_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_q       <= '0;
      delta_valid_q <= 1'b0;
    end else begin
      delta_valid_q <= frame_done.valid;
      if (frame_done.valid) begin
        for (int v = 0; v < NV; v++) begin
          if (32'(frame_done.vc) == v) begin
            delta_q[v] <= DELTA_W'(ctrl.reservation[v]) * DELTA_W'(frame_done.words)
                        - (DELTA_W'(frame_done.words) << SHARE_SHIFT);
          end else begin
            delta_q[v] <= DELTA_W'(ctrl.reservation[v]) * DELTA_W'(frame_done.words);
          end
        end
      end
    end
  end

  // STAGE 2: SATURATING ADD
  logic [NV-1:0][BW_W-1:0] bandwidth_q;
  logic [NV-1:0][BW_W-1:0] bandwidth_next;
  logic [NV-1:0]           at_min_next;
  logic [NV-1:0]           overuse_q;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic signed [SUM_W-1:0] sum;
      sum = SUM_W'($signed(bandwidth_q[v])) + SUM_W'($signed(delta_q[v]));
      at_min_next[v] = 1'b0;
      if (sum >= SUM_W'($signed(ctrl.bw_max[v]))) begin
        bandwidth_next[v] = ctrl.bw_max[v];
      end else if (sum <= SUM_W'($signed(ctrl.bw_min[v]))) begin
        bandwidth_next[v] = ctrl.bw_min[v];
        at_min_next[v] = 1'b1;
      end else begin
        bandwidth_next[v] = BW_W'(sum);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bandwidth_q <= '0;
      overuse_q   <= '0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        overuse_q[v] <= delta_valid_q && at_min_next[v] &&
            $signed(bandwidth_q[v]) > $signed(ctrl.bw_min[v]);
      end
      if (delta_valid_q) begin
        bandwidth_q <= bandwidth_next;
      end
    end
  end

  // UNDER-USE TIMERS
  // A VC pulses once per stay at the maximum, after under_time cycles there. A time of
  // zero turns the check off.
  logic [NV-1:0][TIME_W-1:0] at_max_count_q;
  logic [NV-1:0]             underuse_done_q;
  logic [NV-1:0]             underuse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_max_count_q  <= '0;
      underuse_done_q <= '0;
      underuse_q      <= '0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        underuse_q[v] <= 1'b0;
        if ($signed(bandwidth_q[v]) < $signed(ctrl.bw_max[v])) begin
          at_max_count_q[v]  <= '0;
          underuse_done_q[v] <= 1'b0;
        end else if (at_max_count_q[v] < ctrl.under_time[v]) begin
          at_max_count_q[v] <= at_max_count_q[v] + TIME_W'(1);
        end else if (!underuse_done_q[v] && ctrl.under_time[v] != '0) begin
          underuse_q[v]      <= 1'b1;
          underuse_done_q[v] <= 1'b1;
        end
      end
    end
  end

  assign bandwidth   = bandwidth_q;
  assign ev_overuse  = overuse_q;
  assign ev_underuse = underuse_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_frame_done_vc :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done.valid |-> 32'(frame_done.vc) < NV)
  else $error("sdl_mac_bw: frame_done for a VC that is not built");

  a_frame_done_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done.valid |-> frame_done.words != '0 && 32'(frame_done.words) <= MAX_FRAME_WORDS)
  else $error("sdl_mac_bw: frame_done length out of range");

  for (genvar v = 0; v < NV; v++) begin : g_check
    a_within_limits :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        delta_valid_q
    ) && $signed(
        ctrl.bw_min[v]
    ) < $signed(
        ctrl.bw_max[v]
    ) && $stable(
        ctrl.bw_min[v]
    ) && $stable(
        ctrl.bw_max[v]
    ) |-> $signed(
        bandwidth_q[v]
    ) <= $signed(
        ctrl.bw_max[v]
    ) && $signed(
        bandwidth_q[v]
    ) >= $signed(
        ctrl.bw_min[v]
    ))
    else $error("sdl_mac_bw: counter of VC %0d outside its limits after an update", v);

    a_pulse_once :
    assert property (@(posedge clk) disable iff (!rst_n) underuse_q[v] |=> !underuse_q[v])
    else $error("sdl_mac_bw: under-use of VC %0d flagged twice in a row", v);
  end
`endif
`endif

endmodule
