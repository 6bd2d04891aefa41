// Transmit beat assembly: NACK, ACK, FULL, broadcast and main words into the output stage.
module sdl_rtx_beat
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned BQ_PTR_W = 4,
    localparam int unsigned COUNT_W = 2  // 0 to DP words
) (
    input logic clk,
    input logic rst_n,

    // multi-lane layer
    output sdl_word_t [DP-1:0] tx_words,
    output logic      [DP-1:0] tx_valid,
    output logic      [DP-1:0] tx_frame_end,
    input  logic               tx_ready,
    input  logic               mask_change,
    input  logic               link_up,
    input  logic               dll_reset,

    // receive side
    input  sdl_ack_req_t  ack_req,
    output sdl_ack_sent_t ack_sent,

    // main stream from the scheduler
    input  logic                    abort,
    input  logic                    align_pending,
    input  logic                    full_cond,
    input  logic                    bcast_nest_ok,   // a broadcast frame may start here
    input  sdl_word_t [     DP-1:0] main_words,
    input  logic      [     DP-1:0] main_valid,
    input  logic      [     DP-1:0] main_frame_end,
    output logic                    load,
    output logic      [COUNT_W-1:0] main_count,
    output logic                    full_sent,

    // broadcast stream
    input  sdl_word_t [      DP-1:0] bw_words,
    input  logic      [BQ_PTR_W-1:0] bw_count,
    input  logic      [         1:0] bw_phase,
    output logic      [         1:0] bw_pop
);

  localparam int unsigned BF_WORDS = 4;
  localparam int unsigned IDX_W = DP > 1 ? $clog2(DP) : 1;

  // OUTPUT STAGE
  logic out_room;
  logic load_en;

  assign load_en = out_room && link_up && !abort && !dll_reset;

  // SLOT ASSIGNMENT
  // Each beat is filled with NACK, ACK and FULL words first, then broadcast words, then
  // main words. Single words never split a broadcast frame. A broadcast frame starts only
  // between data frame words, because one of the new polarity nested in an FCT or idle frame
  // of the old polarity would end the far end's retry wait before that frame closes. After a
  // NACK the ALIGN word goes first, so broadcast resends follow it.
  logic                    nack_due;
  logic                    ack_due;
  logic                    full_due;
  logic                    ack_last_b;
  logic                    nack_sel;
  logic                    ack_d_sel;
  logic                    ack_b_sel;
  logic                    full_sel;
  logic      [COUNT_W-1:0] n_single;
  logic      [COUNT_W-1:0] n_bcast;
  logic      [COUNT_W-1:0] n_total;
  sdl_word_t [     DP-1:0] beat_words;
  logic      [     DP-1:0] beat_valid;
  logic      [     DP-1:0] beat_frame_end;
  sdl_word_t               single_word    [3];
  logic      [COUNT_W-1:0] nack_pos;
  logic      [COUNT_W-1:0] ack_pos;
  logic      [COUNT_W-1:0] full_pos;

  always_comb begin
    int unsigned             slots;
    int unsigned             b_avail;
    int unsigned             m_avail;
    logic                    b_start_ok;
    logic                    at_bcast_boundary;
    logic                    single_ok;
    logic        [IDX_W-1:0] b_index;
    logic        [IDX_W-1:0] m_index;
    slots = DP;
    at_bcast_boundary = bw_phase == 2'd0;
    // Single words wait while the ALIGN word of a NACK is due, so the resend starts sooner.
    single_ok = load_en && at_bcast_boundary && !align_pending;
    nack_sel = 1'b0;
    ack_d_sel = 1'b0;
    ack_b_sel = 1'b0;
    full_sel = 1'b0;
    single_word[0] = '0;
    single_word[1] = '0;
    single_word[2] = '0;
    nack_pos = '0;
    ack_pos = '0;
    full_pos = '0;

    // single words
    if (single_ok && ack_req.nack_pending && nack_due) begin
      nack_sel = 1'b1;
      nack_pos = COUNT_W'(DP - slots);
      single_word[0] = cw_word_crc8(CW_NACK, {ack_req.nack_pol, ack_req.nack_last_d});
      slots = slots - 1;
    end
    if (single_ok && slots != 0 && ack_due && (ack_req.d_pending || ack_req.b_pending)) begin
      if (ack_req.b_pending && (!ack_req.d_pending || !ack_last_b)) begin
        ack_b_sel = 1'b1;
        single_word[1] = cw_word_crc8(CW_ACK, {1'b1, ack_req.b_seq});
      end else begin
        ack_d_sel = 1'b1;
        single_word[1] = cw_word_crc8(CW_ACK, {1'b0, ack_req.d_seq});
      end
      ack_pos = COUNT_W'(DP - slots);
      slots   = slots - 1;
    end
    if (single_ok && slots != 0 && full_cond && full_due) begin
      full_sel = 1'b1;
      full_pos = COUNT_W'(DP - slots);
      single_word[2] = cw_word_crc8(CW_FULL, 8'h00);
      slots = slots - 1;
    end
    n_single   = COUNT_W'(DP - slots);

    // broadcast words
    b_start_ok = bcast_nest_ok && !align_pending;
    if (!load_en) begin
      b_avail = 0;
    end else if (b_start_ok) begin
      b_avail = 32'(bw_count);
    end else if (!at_bcast_boundary) begin
      b_avail = BF_WORDS - 32'(bw_phase);
    end else begin
      b_avail = 0;
    end
    n_bcast = COUNT_W'(b_avail < slots ? b_avail : slots);
    slots   = slots - 32'(n_bcast);

    // main words
    m_avail = 0;
    for (int k = 0; k < DP; k++) begin
      if (main_valid[k]) begin
        m_avail = k + 1;
      end
    end
    if (!load_en) begin
      m_avail = 0;
    end
    main_count = COUNT_W'(m_avail < slots ? m_avail : slots);
    n_total = n_single + n_bcast + main_count;

    // beat
    for (int j = 0; j < DP; j++) begin
      b_index = IDX_W'(j - 32'(n_single));
      m_index = IDX_W'(j - 32'(n_single) - 32'(n_bcast));
      beat_valid[j] = j < int'(n_total);
      beat_frame_end[j] = 1'b0;
      if (nack_sel && j == int'(nack_pos)) begin
        beat_words[j] = single_word[0];
      end else if ((ack_d_sel || ack_b_sel) && j == int'(ack_pos)) begin
        beat_words[j] = single_word[1];
      end else if (full_sel && j == int'(full_pos)) begin
        beat_words[j] = single_word[2];
      end else if (j < int'(n_single) + int'(n_bcast)) begin
        beat_words[j] = bw_words[b_index];
      end else begin
        beat_words[j] = main_words[m_index];
        beat_frame_end[j] = beat_valid[j] && main_frame_end[m_index];
      end
    end
  end

  assign load = load_en && n_total != '0;

  // HANDSHAKES
  assign bw_pop = load ? 2'(n_bcast) : 2'd0;
  assign ack_sent.nack = load && nack_sel;
  assign ack_sent.ack_d = load && ack_d_sel;
  assign ack_sent.ack_b = load && ack_b_sel;
  assign full_sent = load && full_sel;

  // OUTPUT STAGE AND SPACING
  sdl_rtx_out #(
      .CFG(CFG)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .tx_words(tx_words),
      .tx_valid(tx_valid),
      .tx_frame_end(tx_frame_end),
      .tx_ready(tx_ready),
      .mask_change(mask_change),
      .link_up(link_up),
      .dll_reset(dll_reset),
      .load(load),
      .beat_words(beat_words),
      .beat_valid(beat_valid),
      .beat_frame_end(beat_frame_end),
      .beat_total(n_total),
      .room(out_room),
      .nack_sel(nack_sel),
      .nack_pos(nack_pos),
      .ack_sel(ack_d_sel || ack_b_sel),
      .ack_b_sel(ack_b_sel),
      .ack_pos(ack_pos),
      .full_sel(full_sel),
      .full_pos(full_pos),
      .nack_due(nack_due),
      .ack_due(ack_due),
      .full_due(full_due),
      .ack_last_b(ack_last_b)
  );

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_align_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_pending |-> !ack_sent.nack && !ack_sent.ack_d && !ack_sent.ack_b && !full_sel)
  else $error("sdl_rtx_beat: single word loaded ahead of the ALIGN word");

  a_bcast_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_phase != 2'd0 && load |-> !nack_sel && !ack_d_sel && !ack_b_sel && !full_sel)
  else $error("sdl_rtx_beat: single word placed inside a broadcast frame");

  a_pop_count :
  assert property (@(posedge clk) disable iff (!rst_n) BQ_PTR_W'(bw_pop) <= bw_count)
  else $error("sdl_rtx_beat: broadcast words taken beyond those queued");

  a_main_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_count != '0 |-> main_valid[IDX_W'(main_count-COUNT_W'(1))])
  else $error("sdl_rtx_beat: main words taken beyond those offered");
`endif
`endif

endmodule
