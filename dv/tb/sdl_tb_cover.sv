// Cover points of the test plan's corner cases for one direction, seen on the wire and ports.
module sdl_tb_cover #(
    parameter int unsigned NL = 1,
    parameter int unsigned NV = 2,
    parameter string NAME = "cover"
) (
    input logic clk,  // near end core clock
    input logic near_rst_n,
    input logic far_rst_n,

    // near end transmit stream, from its lane and link monitors
    input logic [NL-1:0] word_valid,
    input sdl_pkg::sdl_word_t [NL-1:0] word,
    input logic [NL-1:0] word_err,
    input logic [1:0] open_kind,
    input logic [15:0] open_param,
    input bit open_resent,
    input int unsigned data_new,
    input int unsigned data_resent,
    input int unsigned nack_words,
    input logic nack_polarity,
    input int unsigned full_words,
    input int unsigned polarity_flips,
    input int unsigned frames_ended,
    input int unsigned lane_losses,
    input int unsigned aborts,
    input logic [sdl_pkg::MAX_LANES-1:0] align_mask,
    input logic [NL-1:0] lane_down,
    input sdl_tb_pkg::sdl_tb_aim_e aim_kind,
    input int unsigned aim_index,
    input bit aim_resend_only,
    input logic [NL-1:0] aim_hit,
    input int unsigned aimed_frames,
    input int unsigned aimed_words,
    input longint unsigned sent_words[sdl_pkg::MAX_VCS],

    // far end transmit stream
    input int unsigned far_frames_ended,
    input logic [NL-1:0] far_lane_down,
    input longint unsigned far_credit_words[sdl_pkg::MAX_VCS],

    // ports
    input logic near_bc_valid,
    input logic near_bc_ready,
    input logic far_bc_valid,
    input logic far_bc_ready,
    input logic [NL-1:0] far_rx_clk,
    input logic [NL-1:0][19:0] far_rx_data,
    input logic [NL-1:0] far_rx_los,
    input logic [NL-1:0] far_rx_en,

    // slot state of the near end's arbiter model
    input int unsigned slot,
    input logic [sdl_pkg::MAX_VCS-1:0] slot_table[sdl_pkg::SLOTS]
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  localparam logic [1:0] OPEN_DATA = 2'd1;
  localparam logic [1:0] OPEN_IDLE = 2'd3;
  localparam int unsigned STALL_CYCLES = 100;
  localparam int unsigned STUCK_CYCLES = 64;
  localparam int unsigned RECONNECT_CYCLES = 50_000;
  localparam int unsigned ALIGN_NACK_CYCLES = 200;
  localparam int unsigned LATE_WORD = 48;

  typedef enum int {
    CP_LOST_NACK,
    CP_SECOND_ERROR_IN_RESEND,
    CP_FULL_AFTER_RECONNECT,
    CP_LANE_LOSS_IN_FRAME,
    CP_SLOT_BOUNDARY_IN_FRAME,
    CP_SLOT_CUTS_FRAME,
    CP_ALIGN_ERROR,
    CP_BC_BACKPRESSURE,
    CP_ALIGN_BEFORE_NACK,
    CP_BC_DURING_RESEND,
    CP_CC_ERROR,
    CP_LATE_ERROR_MAX_FRAME,
    CP_BC_BACK_TO_BACK,
    CP_ERROR_IN_BC_RESEND,
    CP_CREDIT_EXHAUSTED,
    CP_OUTAGE_AFTER_FRESH_LINK,
    CP_STUCK_RX_DATA,
    CP_BC_STALL_PEER_RESET,
    CP_ABORT_IN_DATA_FRAME,
    CP_LANE_REJOIN,
    CP_BC_DURING_IDLE_FRAME
  } cover_point_e;

  covergroup cg_corner_cases with function sample (cover_point_e point);
    coverpoint point {
      bins lost_nack = {CP_LOST_NACK};
      bins second_error_in_resend = {CP_SECOND_ERROR_IN_RESEND};
      bins full_after_reconnect = {CP_FULL_AFTER_RECONNECT};
      bins lane_loss_in_frame = {CP_LANE_LOSS_IN_FRAME};
      bins slot_boundary_in_frame = {CP_SLOT_BOUNDARY_IN_FRAME};
      bins slot_cuts_frame = {CP_SLOT_CUTS_FRAME};
      bins dr1_align_error = {CP_ALIGN_ERROR};
      bins dr2_bc_backpressure = {CP_BC_BACKPRESSURE};
      bins dr3_align_before_nack = {CP_ALIGN_BEFORE_NACK};
      bins dr4_bc_during_resend = {CP_BC_DURING_RESEND};
      bins dr6_cc_error = {CP_CC_ERROR};
      bins dr7_late_error_max_frame = {CP_LATE_ERROR_MAX_FRAME};
      bins dr8_bc_back_to_back = {CP_BC_BACK_TO_BACK};
      bins dr8_error_in_bc_resend = {CP_ERROR_IN_BC_RESEND};
      bins dr10_credit_exhausted = {CP_CREDIT_EXHAUSTED};
      bins r2_1_outage_after_fresh_link = {CP_OUTAGE_AFTER_FRESH_LINK};
      bins r2_2_stuck_rx_data = {CP_STUCK_RX_DATA};
      bins r2_3_bc_stall_peer_reset = {CP_BC_STALL_PEER_RESET};
      bins r2_4_abort_in_data_frame = {CP_ABORT_IN_DATA_FRAME};
      bins r2_4_lane_rejoin = {CP_LANE_REJOIN};
      bins r2_5_bc_during_idle_frame = {CP_BC_DURING_IDLE_FRAME};
    }
  endgroup

  cg_corner_cases corner_cases = new;
  int unsigned hits[cover_point_e];

  function automatic void hit(input cover_point_e point);
    corner_cases.sample(point);
    if (!hits.exists(point)) hits[point] = 0;
    hits[point]++;
  endfunction

  function automatic int unsigned lanes_in(input logic [MAX_LANES-1:0] mask);
    return $countones(mask);
  endfunction

  // PREVIOUS SAMPLE
  // Everything is sampled on the falling edge, after the monitors' rising-edge updates.
  longint unsigned cycle = 0;
  int unsigned last_nack_words = 0;
  int unsigned last_flips = 0;
  int unsigned last_data_new = 0;
  int unsigned last_data_resent = 0;
  int unsigned last_full_words = 0;
  int unsigned last_frames = 0;
  int unsigned last_far_frames = 0;
  int unsigned last_lane_losses = 0;
  int unsigned last_aborts = 0;
  int unsigned last_aimed_frames = 0;
  int unsigned last_slot = 0;
  logic [1:0] last_open_kind = '0;
  logic [MAX_LANES-1:0] last_align_mask = '0;
  logic [NL-1:0] last_far_lane_down = '0;
  sdl_tb_aim_e last_aim_kind = AIM_NONE;
  int unsigned last_aim_index = 0;
  bit last_aim_resend_only = 0;
  logic near_rst_n_seen = 1'b0;

  // LOST NACK
  // An aimed flip that damages a NACK, followed by the repeat of the same polarity.
  bit nack_lost = 0;
  logic lost_polarity = 1'b0;
  int unsigned lost_count = 0;

  // SECOND ERROR
  bit flip_seen = 0;
  bit resent_since_flip = 0;
  bit new_since_flip = 0;

  // RECONNECT
  bit outage = 0;
  bit after_outage = 0;
  longint unsigned outage_end = 0;
  bit full_after = 0;
  bit resent_after = 0;

  // ALIGN BEFORE NACK
  longint unsigned align_drop_cycle = 0;
  bit align_dropped = 0;

  // LATE ERROR
  bit late_aim = 0;

  // BROADCAST FRAMES IN THE NEAR STREAM
  bit bc_open = 0;
  bit bc_end_last = 0;

  // PORT STALLS
  int unsigned near_bc_refused = 0;
  int unsigned far_bc_stalled = 0;
  bit far_stall_reset = 0;

  // FRESH LINK
  bit fresh_reset = 0;
  bit fresh_frame = 0;

  always @(negedge clk) begin
    cycle++;

    // core reset of either end
    if (near_rst_n !== 1'b1 || far_rst_n !== 1'b1) begin
      nack_lost = 0;
      flip_seen = 0;
      outage = 0;
      after_outage = 0;
      align_dropped = 0;
      bc_open = 0;
      bc_end_last = 0;
    end
    if (near_rst_n !== 1'b1) begin
      fresh_reset = 1;
      fresh_frame = 0;
      if (far_bc_stalled >= STALL_CYCLES && !far_stall_reset) begin
        far_stall_reset = 1;
        hit(CP_BC_STALL_PEER_RESET);
      end
    end

    // lost NACK
    if (aim_hit != '0 && last_aim_kind == AIM_NACK) begin
      nack_lost = 1;
      lost_polarity = nack_polarity;
      lost_count = nack_words;
    end else if (nack_lost && nack_words != lost_count && nack_polarity == lost_polarity) begin
      nack_lost = 0;
      hit(CP_LOST_NACK);
    end

    // second error during a resend
    if (data_resent != last_data_resent) resent_since_flip = 1;
    if (data_new != last_data_new) new_since_flip = 1;
    if (polarity_flips != last_flips) begin
      if (flip_seen && resent_since_flip && !new_since_flip) hit(CP_SECOND_ERROR_IN_RESEND);
      flip_seen = 1;
      resent_since_flip = 0;
      new_since_flip = 0;
    end

    // full retry buffer after a reconnect
    if (lane_down == '1 && near_rst_n === 1'b1 && far_rst_n === 1'b1) outage = 1;
    if (outage && frames_ended != last_frames) begin
      outage = 0;
      after_outage = 1;
      outage_end = cycle;
      full_after = 0;
      resent_after = 0;
    end
    if (after_outage) begin
      if (full_words != last_full_words) full_after = 1;
      if (data_resent != last_data_resent) resent_after = 1;
      if (full_after && resent_after) begin
        hit(CP_FULL_AFTER_RECONNECT);
        after_outage = 0;
      end
      if (cycle > outage_end + RECONNECT_CYCLES) after_outage = 0;
    end

    // lane loss and aborts
    if (lane_losses != last_lane_losses) hit(CP_LANE_LOSS_IN_FRAME);
    if (aborts != last_aborts && last_open_kind == OPEN_DATA) hit(CP_ABORT_IN_DATA_FRAME);

    // ALIGN mask changes on a running link
    if (align_mask != last_align_mask && last_align_mask != '0 && align_mask != '0) begin
      if (lanes_in(align_mask) < lanes_in(last_align_mask)) begin
        align_dropped = 1;
        align_drop_cycle = cycle;
      end else if (lanes_in(align_mask) > lanes_in(last_align_mask)) begin
        hit(CP_LANE_REJOIN);
      end
    end
    if (align_dropped && nack_words != last_nack_words) begin
      hit(CP_ALIGN_BEFORE_NACK);
      align_dropped = 0;
    end
    if (align_dropped && cycle > align_drop_cycle + ALIGN_NACK_CYCLES) align_dropped = 0;

    // slot boundaries
    if (slot != last_slot && open_kind == OPEN_DATA) begin
      hit(CP_SLOT_BOUNDARY_IN_FRAME);
      if (!slot_table[slot][open_param[10:8]]) hit(CP_SLOT_CUTS_FRAME);
    end

    // aimed errors, reported on aim_hit one edge after the word
    if (aim_hit != '0) begin
      case (last_aim_kind)
        AIM_ALIGN: hit(CP_ALIGN_ERROR);
        AIM_CC: hit(CP_CC_ERROR);
        AIM_SBF, AIM_BC_WORD, AIM_BC_END: if (last_aim_resend_only) hit(CP_ERROR_IN_BC_RESEND);
        default: ;
      endcase
      late_aim = last_aim_kind == AIM_DATA_END ||
          (last_aim_kind == AIM_DATA_WORD && last_aim_index >= LATE_WORD);
    end
    if (aimed_frames != last_aimed_frames) begin
      if (late_aim && aimed_words == MAX_FRAME_WORDS) hit(CP_LATE_ERROR_MAX_FRAME);
      late_aim = 0;
    end

    // broadcasts back to back in the near stream
    for (int l = 0; l < NL; l++) begin
      if (word_valid[l] === 1'b1) begin
        if (word_err[l]) begin
          bc_open = 0;
          bc_end_last = 0;
        end else if (is_cw(word[l])) begin
          case (cw_of(
              word[l].data
          ))
            CW_CC, CW_ALIGN: ;
            CW_SBF: begin
              if (bc_end_last) hit(CP_BC_BACK_TO_BACK);
              bc_open = 1;
              bc_end_last = 0;
            end
            CW_END: begin
              bc_end_last = bc_open;
              bc_open = 0;
            end
            default: bc_end_last = 0;
          endcase
        end else begin
          bc_end_last = 0;
        end
      end
    end

    // broadcasts at the ports
    if (near_rst_n === 1'b1 && near_bc_valid === 1'b1 && near_bc_ready === 1'b1) begin
      if (open_kind == OPEN_DATA && open_resent) hit(CP_BC_DURING_RESEND);
      if (open_kind == OPEN_IDLE) hit(CP_BC_DURING_IDLE_FRAME);
    end
    if (far_rst_n === 1'b1 && far_bc_valid === 1'b1 && far_bc_ready !== 1'b1) far_bc_stalled++;
    else begin
      far_bc_stalled  = 0;
      far_stall_reset = 0;
    end
    if (near_rst_n === 1'b1 && near_bc_valid === 1'b1 && near_bc_ready !== 1'b1) near_bc_refused++;
    else near_bc_refused = 0;
    if (near_bc_refused == STALL_CYCLES && far_bc_stalled >= STALL_CYCLES) hit(CP_BC_BACKPRESSURE);

    // credit used up on the wire
    for (int v = 0; v < NV; v++) begin
      if (far_credit_words[v] != 0 && sent_words[v] == far_credit_words[v] &&
          data_new != last_data_new)
        hit(CP_CREDIT_EXHAUSTED);
    end

    // outage of the far end after the near end came up from a core reset
    if (fresh_reset && near_rst_n === 1'b1) begin
      if (far_frames_ended != last_far_frames) fresh_reset = 0;
      else if (frames_ended != last_frames) fresh_frame = 1;
      else if (fresh_frame && far_lane_down == '1 && last_far_lane_down != '1) begin
        hit(CP_OUTAGE_AFTER_FRESH_LINK);
        fresh_reset = 0;
      end
    end

    last_nack_words = nack_words;
    last_flips = polarity_flips;
    last_data_new = data_new;
    last_data_resent = data_resent;
    last_full_words = full_words;
    last_frames = frames_ended;
    last_far_frames = far_frames_ended;
    last_lane_losses = lane_losses;
    last_aborts = aborts;
    last_aimed_frames = aimed_frames;
    last_slot = slot;
    last_open_kind = open_kind;
    last_align_mask = align_mask;
    last_far_lane_down = far_lane_down;
    last_aim_kind = aim_kind;
    last_aim_index = aim_index;
    last_aim_resend_only = aim_resend_only;
  end

  // STUCK RECEIVE DATA
  // Data held still with the clock running and no loss of signal, as from a PHY that lost
  // the far transmitter without noticing. Valid 8b/10b never repeats a 20-bit column that long.
  for (genvar l = 0; l < NL; l++) begin : g_stuck
    logic [19:0] previous = '0;
    int unsigned same = 0;

    always @(posedge far_rx_clk[l]) begin
      if (far_rx_los[l] === 1'b0 && far_rx_en[l] === 1'b1 && far_rx_data[l] === previous) begin
        same++;
        if (same == STUCK_CYCLES) hit(CP_STUCK_RX_DATA);
      end else begin
        same = 0;
      end
      previous = far_rx_data[l];
    end
  end

  final $display("%s:%s", NAME, summary());

  function automatic string summary();
    string text = "";
    cover_point_e point;
    point = point.first();
    forever begin
      text = {text, $sformatf(" %s %0d", point.name(), hits.exists(point) ? hits[point] : 0)};
      if (point == point.last()) break;
      point = point.next();
    end
    return text;
  endfunction

endmodule
