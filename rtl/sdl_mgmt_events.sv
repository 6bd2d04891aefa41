// Event counters and interrupt status of the management block.
module sdl_mgmt_events
  import sdl_pkg::*;
  import sdl_mgmt_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned NV = CFG.num_vcs,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input sdl_lane_stat_t [NL-1:0] lane_stat,  // status fields are read by sdl_mgmt
    input sdl_link_stat_t link_stat,
    input sdl_mac_stat_t mac_stat,
    // verilator lint_on UNUSEDSIGNAL
    input sdl_rtx_ev_t rtx_ev,
    input sdl_rrx_ev_t rrx_ev,
    input sdl_vcb_ev_t vcb_ev,
    input logic [NL-1:0][LANE_COUNTERS-1:0] lane_clear,
    input logic [LINK_COUNTERS-1:0] link_clear,
    input logic [NV-1:0] violation_clear,
    input irq_reg_t irq_clear,  // status bits written with one
    output logic [NL-1:0][LANE_COUNTERS-1:0][COUNT_W-1:0] lane_count,
    output logic [LINK_COUNTERS-1:0][COUNT_W-1:0] link_count,
    output logic [NV-1:0][COUNT_W-1:0] violation_count,
    output irq_reg_t irq_status
);

  // COUNTERS
  logic [           NL-1:0][LANE_COUNTERS-1:0] lane_event;
  logic [LINK_COUNTERS-1:0][        SEQ_W-1:0] link_step;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      lane_event[l] = {
        lane_stat[l].ev_los,
        lane_stat[l].ev_bucket_overflow,
        lane_stat[l].ev_disp_err,
        lane_stat[l].ev_code_err
      };
    end
  end

  always_comb begin
    link_step = '0;
    link_step[CNT_CRC_ERR] = SEQ_W'(rrx_ev.ev_crc_err);
    link_step[CNT_SEQ_ERR] = SEQ_W'(rrx_ev.ev_seq_err);
    link_step[CNT_FRAME_ERR] = SEQ_W'(rrx_ev.ev_frame_err);
    link_step[CNT_CODE_ERR] = SEQ_W'(rrx_ev.ev_code_err);
    link_step[CNT_STRIPE_ERR] = SEQ_W'(link_stat.ev_stripe_err);
    link_step[CNT_ALIGN_ERR] = SEQ_W'(link_stat.ev_align_err);
    link_step[CNT_NACK_TX] = SEQ_W'(rrx_ev.ev_nack_tx);
    link_step[CNT_NACK_RX] = SEQ_W'(rtx_ev.ev_nack_rx);
    link_step[CNT_RETRY_TX] = SEQ_W'(rtx_ev.ev_episode);
    link_step[CNT_RETRY_RX] = SEQ_W'(rrx_ev.ev_episode);
    link_step[CNT_FRAMES_RESENT] = SEQ_W'(rtx_ev.ev_frame_resent);
    link_step[CNT_FULL_TX] = SEQ_W'(rtx_ev.ev_full_tx);
    link_step[CNT_FULL_RX] = SEQ_W'(rrx_ev.ev_full_rx);
    link_step[CNT_PEER_RESET] = SEQ_W'(link_stat.ev_peer_reset);
    link_step[CNT_FRAMES_LOST] = rtx_ev.ev_lost_valid ? rtx_ev.lost_frames : '0;
    link_step[CNT_BC_LOST] = vcb_ev.ev_bc_lost_valid ? SEQ_W'(vcb_ev.bc_lost) : '0;
    link_step[CNT_FRAMES_OK] = SEQ_W'(rrx_ev.ev_frame_ok);
  end

  for (genvar l = 0; l < NL; l++) begin : g_lane
    for (genvar c = 0; c < LANE_COUNTERS; c++) begin : g_counter
      sdl_mgmt_counter u_counter (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(lane_clear[l][c]),
          .step (lane_event[l][c]),
          .count(lane_count[l][c])
      );
    end
  end

  for (genvar c = 0; c < LINK_COUNTERS; c++) begin : g_link
    sdl_mgmt_counter #(
        .STEP_W(SEQ_W)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(link_clear[c]),
        .step (link_step[c]),
        .count(link_count[c])
    );
  end

  for (genvar v = 0; v < NV; v++) begin : g_violation
    sdl_mgmt_counter u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(violation_clear[v]),
        .step (vcb_ev.ev_rx_overflow[v]),
        .count(violation_count[v])
    );
  end

  // INTERRUPTS
  // A source that fires in the cycle of a clearing write leaves its bit set.
  irq_reg_t          irq_source;
  irq_reg_t          irq_status_q;
  logic              link_up_q;
  logic     [NL-1:0] lane_fault;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      lane_fault[l] = lane_stat[l].ev_bucket_overflow || lane_stat[l].ev_los;
    end
  end

  always_comb begin
    irq_source                  = '0;
    irq_source.link_up          = link_stat.link_up && !link_up_q;
    irq_source.link_down        = !link_stat.link_up && link_up_q;
    irq_source.peer_reset       = link_stat.ev_peer_reset;
    irq_source.retry            = rtx_ev.ev_episode || rrx_ev.ev_episode != '0;
    irq_source.lane_fault       = |lane_fault;
    irq_source.credit_violation = |vcb_ev.ev_rx_overflow;
    irq_source.frames_lost      = link_step[CNT_FRAMES_LOST] != '0 || link_step[CNT_BC_LOST] != '0;
    irq_source.overuse          = mac_stat.ev_overuse & irq_defined(NV).overuse;
    irq_source.underuse         = mac_stat.ev_underuse & irq_defined(NV).underuse;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      link_up_q    <= 1'b0;
    end else begin
      link_up_q <= link_stat.link_up;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_source;
    end
  end

  assign irq_status = irq_status_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_defined_only :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status & ~irq_defined(NV)) == '0)
  else $error("sdl_mgmt_events: interrupt status bit outside the defined set");

  // A beat ends at most one frame per word, and a lane column holds at most one D frame
  // END in two words.
  a_frames_ok_step :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(link_step[CNT_FRAMES_OK]) <= DP)
  else $error("sdl_mgmt_events: more accepted frames than words in a beat");

  a_frames_resent_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(link_step[CNT_FRAMES_RESENT]) <= (NL + 1) / 2)
  else $error("sdl_mgmt_events: more resent frames than a lane column can end");

  a_receive_error_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(link_step[CNT_CRC_ERR]) <= DP && 32'(link_step[CNT_SEQ_ERR]) <= DP
      && 32'(link_step[CNT_FRAME_ERR]) <= DP && 32'(link_step[CNT_CODE_ERR]) <= DP + 1
      && 32'(link_step[CNT_RETRY_RX]) <= DP + 1)
  else $error("sdl_mgmt_events: receive error step beyond the words of a beat");
`endif
`endif

endmodule
