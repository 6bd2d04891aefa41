// Receive buffer of one VC: committed frame words to AXI4-Stream packets.
module sdl_vcb_rx
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter type axis_req_t = sdl_axis64_req_t,
    parameter type axis_rsp_t = sdl_axis_rsp_t,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned PTR_W = $clog2(CFG.rx_vc_words) + 1
) (
    input logic clk,
    input logic rst_n,

    // committed words of this VC
    input sdl_word_t [DP-1:0] in_words,
    input logic      [DP-1:0] in_valid,
    input logic               dll_reset,

    // packet sink
    output axis_req_t m_axis_req,
    input  axis_rsp_t m_axis_rsp,

    // flow control
    output logic [PTR_W-1:0] used_words,
    output logic             overflow
);

  localparam int unsigned DEPTH_WORDS = CFG.rx_vc_words;
  localparam int unsigned BEAT_BYTES = 4 * DP;
  localparam int unsigned STAGE_WORDS = 4 * DP;
  localparam int unsigned PREFETCH_WORDS = 4 * DP;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_WORDS + 1);
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_WORDS + 1);
  localparam int unsigned APPEND_W = $clog2(DP + 2);
  localparam int unsigned POP_W = $clog2(DP + 1);
  localparam sdl_word_t EEP_WORD = '{k: 4'b1111, data: {K_FILL, K_FILL, K_FILL, K_EEP}};

  if ($bits(
          m_axis_req.tdata
      ) != 32 * DP || $bits(
          m_axis_req.tkeep
      ) != BEAT_BYTES) begin : g_beat_check
    $error("sdl_vcb_rx: tdata must carry exactly the datapath words");
  end

  // STORE
  sdl_word_t [DP:0] append_words;
  logic [APPEND_W-1:0] append_count;
  logic [PTR_W-1:0] write_ptr;
  logic [STAGE_CNT_W-1:0] stage_count_next;
  logic [PTR_W-1:0] fetch_ptr;
  sdl_word_t [DP-1:0] head_words;
  logic [PREFETCH_CNT_W-1:0] head_count;
  logic [POP_W-1:0] pop;

  sdl_vcb_store #(
      .CFG(CFG),
      .DEPTH_WORDS(DEPTH_WORDS),
      .STAGE_WORDS(STAGE_WORDS),
      .PREFETCH_WORDS(PREFETCH_WORDS)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .append_words(append_words),
      .append_count(append_count),
      .write_ptr(write_ptr),
      .stage_count_next(stage_count_next),
      .restart(1'b0),
      .restart_ptr('0),
      .fetch_ptr(fetch_ptr),
      .head_words(head_words),
      .head_count(head_count),
      .pop(pop)
  );

  // INPUT AND OVERFLOW
  // Credit covers the whole buffer, so a packet cut short may find no free word for its
  // errored end. The EEP word then waits in eep_pending_q, counts as used, and goes in
  // ahead of any later word as soon as the sink frees a word.
  logic packet_open_q;
  logic packet_open_d;
  logic dropping_q;
  logic dropping_d;
  logic eep_pending_q;
  logic eep_pending_d;
  logic overflow_d;
  logic overflow_q;
  logic [PTR_W-1:0] stored_words;
  logic [PTR_W-1:0] free_words;
  logic [PTR_W-1:0] free_left;

  assign stored_words = write_ptr - fetch_ptr;
  assign free_words   = PTR_W'(DEPTH_WORDS) - stored_words;
  assign used_words   = stored_words + PTR_W'(eep_pending_q);

  function automatic logic append_room(input logic [PTR_W-1:0] free,
                                       input logic [APPEND_W-1:0] count);
    return free != '0 && 32'(count) <= DP;
  endfunction

  always_comb begin
    append_words = '0;
    append_count = '0;
    packet_open_d = packet_open_q;
    dropping_d = dropping_q;
    eep_pending_d = eep_pending_q;
    overflow_d = 1'b0;
    free_left = free_words;

    // held errored end
    if (eep_pending_q && free_left != '0) begin
      append_words[0] = EEP_WORD;
      append_count = APPEND_W'(1);
      free_left = free_left - PTR_W'(1);
      eep_pending_d = 1'b0;
    end

    // new words
    for (int i = 0; i < DP; i++) begin
      if (in_valid[i]) begin
        if (dropping_d) begin
          dropping_d = ~|in_words[i].k;
        end else if (!eep_pending_d && free_left != '0) begin
          append_words[append_count] = in_words[i];
          append_count = append_count + APPEND_W'(1);
          free_left = free_left - PTR_W'(1);
          packet_open_d = ~|in_words[i].k;
        end else begin
          overflow_d = 1'b1;
          if (packet_open_d) begin
            eep_pending_d = 1'b1;
            packet_open_d = 1'b0;
          end
          dropping_d = ~|in_words[i].k;
        end
      end
    end

    // Words of the cycle with the peer reset still belong to the old link session.
    if (dll_reset) begin
      dropping_d = 1'b0;
      if (packet_open_d) begin
        if (append_room(free_left, append_count)) begin
          append_words[append_count] = EEP_WORD;
          append_count = append_count + APPEND_W'(1);
        end else begin
          eep_pending_d = 1'b1;
        end
        packet_open_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
      dropping_q <= 1'b0;
      eep_pending_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      packet_open_q <= packet_open_d;
      dropping_q <= dropping_d;
      eep_pending_q <= eep_pending_d;
      overflow_q <= overflow_d;
    end
  end

  assign overflow = overflow_q;

  // BEAT FORMING
  // A beat holds up to DP words and ends after the first word with a K character, so a
  // packet never shares a beat with the next one.
  axis_req_t beat_q;
  axis_req_t beat_d;
  logic load;
  logic beat_ready;
  logic beat_end;
  logic [POP_W-1:0] beat_count;
  logic end_is_eop;
  logic marker_seen;

  assign load = !beat_q.tvalid || m_axis_rsp.tready;

  always_comb begin
    beat_end   = 1'b0;
    beat_count = '0;
    end_is_eop = 1'b1;
    for (int j = 0; j < DP; j++) begin
      if (!beat_end && PREFETCH_CNT_W'(j) < head_count) begin
        beat_count = beat_count + POP_W'(1);
        if (|head_words[j].k) begin
          beat_end   = 1'b1;
          // marker is the first K character of the end word
          end_is_eop = 1'b0;
          for (int b = 3; b >= 0; b--) begin
            if (head_words[j].k[b]) begin
              end_is_eop = head_words[j].data[8*b+:8] == K_EOP;
            end
          end
        end
      end
    end
    beat_ready = beat_end || head_count >= PREFETCH_CNT_W'(DP);

    beat_d = '0;
    beat_d.tvalid = beat_ready;
    beat_d.tlast = beat_end;
    beat_d.tuser = beat_end && !end_is_eop;
    for (int j = 0; j < DP; j++) begin
      marker_seen = 1'b0;
      for (int b = 0; b < 4; b++) begin
        marker_seen = marker_seen || head_words[j].k[b];
        if (POP_W'(j) < beat_count && !marker_seen) begin
          beat_d.tkeep[4*j+b] = 1'b1;
          beat_d.tdata[8*(4*j+b)+:8] = head_words[j].data[8*b+:8];
        end
      end
    end
  end

  assign pop = (load && beat_ready) ? beat_count : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (load) begin
      beat_q <= beat_d;
    end
  end

  assign m_axis_req = beat_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_req.tvalid && !m_axis_rsp.tready |=> m_axis_req.tvalid && $stable(
      m_axis_req
  ))
  else $error("sdl_vcb_rx: beat changed while waiting");

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_words <= PTR_W'(DEPTH_WORDS))
  else $error("sdl_vcb_rx: buffer overrun");

  a_pending_closed :
  assert property (@(posedge clk) disable iff (!rst_n) eep_pending_q |-> !packet_open_q)
  else $error("sdl_vcb_rx: errored end held while a packet is open");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_count_next) <= STAGE_WORDS)
  else $error("sdl_vcb_rx: staging overrun");

  a_drop_closed :
  assert property (@(posedge clk) disable iff (!rst_n) dropping_q |-> !packet_open_q)
  else $error("sdl_vcb_rx: dropping inside an open packet");
`endif
`endif

endmodule
