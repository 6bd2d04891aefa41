// Transmit buffer of one VC: AXI4-Stream packets to N-char words for the frame builder.
module sdl_vcb_tx
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter type axis_req_t = sdl_axis64_req_t,
    parameter type axis_rsp_t = sdl_axis_rsp_t,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n, // released one cycle before rst_n

    // packet source
    input  axis_req_t s_axis_req,
    output axis_rsp_t s_axis_rsp,

    // frame builder
    output sdl_word_t [      DP-1:0] head_words,
    output logic      [      DP-1:0] head_avail,
    input  logic      [         1:0] take,
    input  logic                     commit_valid,
    input  logic      [   LEN_W-1:0] commit_words,
    input  logic                     rollback,
    input  logic                     dll_reset,
    output logic      [CREDIT_W-1:0] words_ready
);

  localparam int unsigned DEPTH_WORDS = CFG.tx_vc_words;
  localparam int unsigned PTR_W = $clog2(DEPTH_WORDS) + 1;
  localparam int unsigned BEAT_BYTES = 4 * DP;
  localparam int unsigned EXT_BYTES = 4 * (DP + 1);
  localparam int unsigned MAX_APPEND = DP + 1;
  localparam bit TWO_PORT = DP > 1;  // one-word entries do not fit the store
  localparam int unsigned STAGE_WORDS = TWO_PORT ? 2 * DP : 4 * DP;
  localparam int unsigned PREFETCH_WORDS = 4 * DP;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_WORDS + 1);
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_WORDS + 1);
  localparam int unsigned APPEND_W = $clog2(DP + 2);
  localparam int unsigned POP_W = $clog2(DP + 1);
  localparam int unsigned FILL_LIMIT = DEPTH_WORDS - MAX_APPEND;

  if ($bits(
          s_axis_req.tdata
      ) != 32 * DP || $bits(
          s_axis_req.tkeep
      ) != BEAT_BYTES) begin : g_beat_check
    $error("sdl_vcb_tx: tdata must carry exactly the datapath words");
  end

  typedef enum logic {
    TX_NORMAL,
    TX_DISCARD  // rest of a partly sent packet is dropped
  } tx_mode_e;

  // BEAT TO WORDS
  logic [EXT_BYTES-1:0] keep_ext;
  logic [EXT_BYTES:0] keep_before;  // keep_before[i] is the keep bit of byte i - 1
  logic [8*EXT_BYTES-1:0] data_ext;
  logic [7:0] marker;
  sdl_word_t [DP:0] beat_word;
  logic [APPEND_W-1:0] beat_count;

  always_comb begin
    keep_ext = '0;
    data_ext = '0;
    keep_ext[BEAT_BYTES-1:0] = s_axis_req.tlast ? s_axis_req.tkeep : '1;
    data_ext[8*BEAT_BYTES-1:0] = s_axis_req.tdata;
    keep_before = {keep_ext, 1'b1};
    marker = s_axis_req.tuser ? K_EEP : K_EOP;

    for (int j = 0; j <= DP; j++) begin
      for (int b = 0; b < 4; b++) begin
        if (keep_ext[4*j+b]) begin
          beat_word[j].data[8*b+:8] = data_ext[8*(4*j+b)+:8];
          beat_word[j].k[b] = 1'b0;
        end else if (keep_before[4*j+b]) begin
          beat_word[j].data[8*b+:8] = marker;
          beat_word[j].k[b] = 1'b1;
        end else begin
          beat_word[j].data[8*b+:8] = K_FILL;
          beat_word[j].k[b] = 1'b1;
        end
      end
    end

    // A last beat ends in the first word that is not full, which may be one past the beat.
    beat_count = APPEND_W'(DP);
    if (s_axis_req.tlast) begin
      beat_count = APPEND_W'(1);
      for (int j = 1; j <= DP; j++) begin
        if (keep_ext[4*j-1]) begin
          beat_count = beat_count + APPEND_W'(1);
        end
      end
    end
  end

  // STORE
  logic tready_q;
  logic accept;
  logic [APPEND_W-1:0] append_count;
  logic [PTR_W-1:0] write_ptr;
  logic [STAGE_CNT_W-1:0] stage_count_next;
  logic restart;
  logic [PTR_W-1:0] restart_ptr;
  logic [PTR_W-1:0] fetch_ptr;
  logic [PREFETCH_CNT_W-1:0] head_count;
  logic [POP_W-1:0] pop;

  assign accept = s_axis_req.tvalid && tready_q;
  assign append_count = accept ? beat_count : '0;

  sdl_vcb_store #(
      .CFG(CFG),
      .DEPTH_WORDS(DEPTH_WORDS),
      .TWO_PORT(TWO_PORT),
      .STAGE_WORDS(STAGE_WORDS),
      .PREFETCH_WORDS(PREFETCH_WORDS)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .append_words(beat_word),
      .append_count(append_count),
      .write_ptr(write_ptr),
      .stage_count_next(stage_count_next),
      .restart(restart),
      .restart_ptr(restart_ptr),
      .fetch_ptr(fetch_ptr),
      .head_words(head_words),
      .head_count(head_count),
      .pop(pop)
  );

  // TAKE, COMMIT AND PEER RESET
  tx_mode_e mode_q;
  tx_mode_e mode_d;
  logic [PTR_W-1:0] taken_q;
  logic [PTR_W-1:0] taken_d;
  logic [PTR_W-1:0] commit_q;
  logic [PTR_W-1:0] commit_d;
  logic [PTR_W-1:0] write_d;
  logic [PTR_W-1:0] unsent_d;  // pointer difference, taken modulo the pointer width
  logic end_taken_q;  // last word taken ends a packet
  logic end_taken_d;
  logic end_committed_q;  // last word committed ends a packet
  logic end_committed_d;
  logic discard_done;
  logic [CREDIT_W-1:0] words_ready_q;
  logic tready_d;
  int unsigned stage_after_write;

  always_comb begin
    pop = '0;
    discard_done = 1'b0;
    if (mode_q == TX_DISCARD) begin
      for (int j = 0; j < DP; j++) begin
        if (!discard_done && PREFETCH_CNT_W'(j) < head_count) begin
          pop = pop + POP_W'(1);
          discard_done = |head_words[j].k;
        end
      end
    end else begin
      pop = POP_W'(take);
    end
  end

  always_comb begin
    mode_d = mode_q;
    if (mode_q == TX_DISCARD && discard_done) begin
      mode_d = TX_NORMAL;
    end

    // A commit always covers every word taken so far, so the end flag of the last word
    // taken is the one of the last word committed. Discarded words are freed at once.
    commit_d = commit_q;
    end_committed_d = end_committed_q;
    if (commit_valid) begin
      commit_d = commit_d + PTR_W'(commit_words);
      end_committed_d = end_taken_q;
    end
    if (mode_q == TX_DISCARD) begin
      commit_d = commit_d + PTR_W'(pop);
      end_committed_d = end_committed_d || discard_done;
    end

    end_taken_d = end_taken_q;
    if (pop != '0) begin
      end_taken_d = |head_words[pop-POP_W'(1)].k;
    end

    if (dll_reset) begin
      mode_d = end_committed_d ? TX_NORMAL : TX_DISCARD;
    end
    restart = dll_reset || rollback;
    restart_ptr = commit_d;

    taken_d = taken_q;
    if (restart) begin
      taken_d = commit_d;
      end_taken_d = end_committed_d;
    end else begin
      taken_d = taken_q + PTR_W'(pop);
    end

    write_d = write_ptr + PTR_W'(append_count);
    unsent_d = write_d - taken_d;
    // A write port of its own takes an entry in every cycle in which staging holds one.
    stage_after_write = 32'(stage_count_next);
    if (TWO_PORT && stage_after_write >= DP) begin
      stage_after_write = stage_after_write - DP;
    end
    tready_d = stage_after_write <= STAGE_WORDS - MAX_APPEND
            && write_d - commit_d <= PTR_W'(FILL_LIMIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= TX_NORMAL;
      taken_q <= '0;
      commit_q <= '0;
      end_taken_q <= 1'b1;
      end_committed_q <= 1'b1;
      words_ready_q <= '0;
    end else begin
      mode_q <= mode_d;
      taken_q <= taken_d;
      commit_q <= commit_d;
      end_taken_q <= end_taken_d;
      end_committed_q <= end_committed_d;
      words_ready_q <= (mode_d == TX_NORMAL) ? CREDIT_W'(unsent_d) : '0;
    end
  end

  // This register leaves reset one cycle before the buffer, so it loads the empty-buffer
  // value at the edge that releases the buffer and tready is high from the first cycle.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= tready_d;
    end
  end

  // OUTPUTS
  always_comb begin
    s_axis_rsp = '0;
    s_axis_rsp.tready = tready_q;
    for (int j = 0; j < DP; j++) begin
      head_avail[j] = mode_q == TX_NORMAL && PREFETCH_CNT_W'(j) < head_count;
    end
  end

  assign words_ready = words_ready_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  logic [BEAT_BYTES:0] keep_pad;
  assign keep_pad = {1'b0, s_axis_req.tkeep};

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready_q)
  else $error("sdl_vcb_tx: tready high while the buffer is in reset");

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req.tvalid && !tready_q |=> s_axis_req.tvalid && $stable(
      s_axis_req
  ))
  else $error("sdl_vcb_tx: beat changed while waiting");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req.tvalid && s_axis_req.tlast |-> ((keep_pad + 1'b1) & keep_pad) == '0)
  else $error("sdl_vcb_tx: tkeep not contiguous from byte 0");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_req.tvalid && !s_axis_req.tlast |-> &s_axis_req.tkeep)
  else $error("sdl_vcb_tx: partial beat before tlast");

  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      take != '0 |-> mode_q == TX_NORMAL && PREFETCH_CNT_W'(take) <= head_count)
  else $error("sdl_vcb_tx: take beyond the words offered");

  a_commit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> mode_q == TX_NORMAL && commit_q + PTR_W'(commit_words) == taken_q)
  else $error("sdl_vcb_tx: commit does not cover exactly the words taken");

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_ptr - commit_q <= PTR_W'(DEPTH_WORDS))
  else $error("sdl_vcb_tx: buffer overrun");

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(words_ready_q) <= DEPTH_WORDS)
  else $error("sdl_vcb_tx: words ready beyond the buffer");

  a_taken_bound :
  assert property (@(posedge clk) disable iff (!rst_n) taken_q - commit_q <= write_ptr - commit_q)
  else $error("sdl_vcb_tx: taken pointer beyond the written words");

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_q == TX_NORMAL |-> fetch_ptr - taken_q <= write_ptr - taken_q)
  else $error("sdl_vcb_tx: fetch pointer outside the unsent words");
`endif
`endif

endmodule
