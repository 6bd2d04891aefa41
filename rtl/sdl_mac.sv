// Medium access controller: far-end credit, precedence arbitration and the slot schedule.
module sdl_mac
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NV = CFG.num_vcs
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  sdl_fct_t                                  fct_rx,
    input  logic          [     NV-1:0][CREDIT_W-1:0] txb_words_ready,
    input  logic          [        1:0]               txb_take,
    input  logic          [   VC_W-1:0]               txb_vc,
    input  logic          [  LEN_W+4:0]               retry_free_words,
    output sdl_grant_t                                grant,
    input  logic                                      grant_take,
    input  sdl_vc_words_t                             refund,
    input  sdl_vc_words_t                             frame_done,
    input  logic                                      dll_reset,
    input  logic                                      link_up,
    input  logic                                      slot_tick,
    output logic                                      slot_cut,
    output logic          [MAX_VCS-1:0]               slot_mask,
    input  sdl_mac_ctrl_t                             ctrl,
    input  sdl_slot_wr_t                              slot_wr,
    input  logic                                      slot_read,
    input  logic          [ SLOT_W-1:0]               slot_read_index,
    output logic          [MAX_VCS-1:0]               slot_read_mask,
    output logic          [     NV-1:0][CREDIT_W-1:0] credit,
    output sdl_mac_stat_t                             stat
);

  localparam int unsigned ROOM_W = $bits(retry_free_words);
  localparam int unsigned FCT_SHIFT = $clog2(FCT_UNIT_WORDS);
  localparam int unsigned CREDIT_SUM_W = CREDIT_W + 2;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam logic [LEN_W-1:0] FRAME_MAX = LEN_W'(MAX_FRAME_WORDS);
  localparam sdl_mac_ctrl_t CTRL_SHAPE = '0;
  localparam int unsigned BW_W = $bits(CTRL_SHAPE.bw_max[0]);
  localparam int unsigned KEY_W = PRIO_W + BW_W;

  function automatic logic [LEN_W-1:0] cap_frame(input logic [CREDIT_W-1:0] words);
    return (words >= CREDIT_W'(MAX_FRAME_WORDS)) ? FRAME_MAX : LEN_W'(words);
  endfunction

  // SLOT SCHEDULE
  logic              mask_load;
  logic [SLOT_W-1:0] slot;
  logic [    NV-1:0] allowed;
  logic              cut;
  logic [    NV-1:0] read_mask;

  sdl_mac_slot #(
      .CFG(CFG)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_tick (slot_tick),
      .ctrl      (ctrl),
      .slot_wr   (slot_wr),
      .read      (slot_read),
      .read_index(slot_read_index),
      .read_mask (read_mask),
      .mask_load (mask_load),
      .slot      (slot),
      .mask      (allowed),
      .cut       (cut)
  );

  assign slot_cut = cut;
  assign slot_mask = MAX_VCS'(allowed);
  assign slot_read_mask = MAX_VCS'(read_mask);

  // BANDWIDTH CREDIT
  logic [NV-1:0][BW_W-1:0] bandwidth;
  logic [NV-1:0]           ev_overuse;
  logic [NV-1:0]           ev_underuse;

  sdl_mac_bw #(
      .CFG(CFG)
  ) u_bw (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_done (frame_done),
      .ctrl       (ctrl),
      .bandwidth  (bandwidth),
      .ev_overuse (ev_overuse),
      .ev_underuse(ev_underuse)
  );

  assign stat.slot        = slot;
  assign stat.ev_overuse  = MAX_VCS'(ev_overuse);
  assign stat.ev_underuse = MAX_VCS'(ev_underuse);

  // TAKE
  logic take;

  assign take = grant_take && grant.valid && !dll_reset;

  // HELD WORDS
  // Granted words wait here until their frame takes them, because txb_words_ready only
  // falls as words are taken. The take and report inputs are registered first, so only
  // grant_take reaches these counters in its own cycle.
  logic          [     1:0]               words_taken_q;
  logic          [VC_W-1:0]               words_vc_q;
  sdl_vc_words_t                          done_q;
  sdl_vc_words_t                          refund_q;
  logic          [  NV-1:0][CREDIT_W-1:0] untaken_q;
  logic          [  NV-1:0][CREDIT_W-1:0] taken_q;
  logic          [  NV-1:0][CREDIT_W-1:0] untaken_next;
  logic          [  NV-1:0][CREDIT_W-1:0] taken_next;
  logic          [  NV-1:0][CREDIT_W-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_taken_q <= '0;
      words_vc_q    <= '0;
      done_q        <= '0;
      refund_q      <= '0;
    end else if (dll_reset) begin
      words_taken_q <= '0;
      words_vc_q    <= '0;
      done_q        <= '0;
      refund_q      <= '0;
    end else begin
      words_taken_q <= txb_take;
      words_vc_q    <= txb_vc;
      done_q        <= frame_done;
      refund_q      <= refund;
    end
  end

  // A report of R words first removes up to R taken words of its VC. The rest were never
  // taken (a cut) or are shown again (a rollback), so they leave the untaken count.
  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic [CREDIT_SUM_W-1:0] reported;
      logic [CREDIT_SUM_W-1:0] taken_now;
      logic [CREDIT_SUM_W-1:0] added;
      logic [CREDIT_SUM_W-1:0] released;
      reported = '0;
      if (done_q.valid && 32'(done_q.vc) == v) begin
        reported = reported + CREDIT_SUM_W'(done_q.words);
      end
      if (refund_q.valid && 32'(refund_q.vc) == v) begin
        reported = reported + CREDIT_SUM_W'(refund_q.words);
      end
      taken_now = '0;
      if (32'(words_vc_q) == v) begin
        taken_now = CREDIT_SUM_W'(words_taken_q);
      end

      if (reported >= CREDIT_SUM_W'(taken_q[v])) begin
        taken_next[v] = CREDIT_W'(taken_now);
        released = taken_now + reported - CREDIT_SUM_W'(taken_q[v]);
      end else begin
        taken_next[v] = CREDIT_W'(CREDIT_SUM_W'(taken_q[v]) - reported + taken_now);
        released = taken_now;
      end

      added = CREDIT_SUM_W'(untaken_q[v]);
      if (take && 32'(grant.vc) == v) begin
        added = added + CREDIT_SUM_W'(grant.len);
      end
      untaken_next[v] = (released >= added) ? '0 : CREDIT_W'(added - released);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      untaken_q <= '0;
      taken_q   <= '0;
    end else if (dll_reset) begin
      untaken_q <= '0;
      taken_q   <= '0;
    end else begin
      untaken_q <= untaken_next;
      taken_q   <= taken_next;
    end
  end

  // The untaken count sees a take one cycle after txb_words_ready does, so the registered
  // take is subtracted once more here.
  always_comb begin
    for (int v = 0; v < NV; v++) begin
      held[v] = untaken_q[v];
      if (32'(words_vc_q) == v) begin
        held[v] = (untaken_q[v] > CREDIT_W'(words_taken_q))
            ? untaken_q[v] - CREDIT_W'(words_taken_q) : '0;
      end
    end
  end

  // FAR-END CREDIT
  // A refund is accepted only up to the words of its VC that are granted and not yet
  // reported. After dll_reset there are none, so a late refund of a frame from before the
  // reset adds no credit.
  logic [          NV-1:0][CREDIT_W-1:0] credit_q;
  logic [          NV-1:0][CREDIT_W-1:0] credit_next;
  logic [          NV-1:0]               credit_clamp;  // credit_next held at CREDIT_MAX
  logic [       LEN_W-1:0]               refund_words;
  logic [CREDIT_SUM_W-1:0]               refund_open;

  always_comb begin
    refund_words = '0;
    refund_open  = CREDIT_SUM_W'(untaken_q[refund_q.vc]) + CREDIT_SUM_W'(taken_q[refund_q.vc]);
    if (refund_q.valid) begin
      refund_words = refund_q.words;
      if (CREDIT_SUM_W'(refund_q.words) > refund_open) begin
        refund_words = LEN_W'(refund_open);
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic [CREDIT_SUM_W-1:0] gained;
      logic [CREDIT_SUM_W-1:0] spent;
      gained = CREDIT_SUM_W'(credit_q[v]);
      if (fct_rx.valid && 32'(fct_rx.vc) == v) begin
        gained = gained + (CREDIT_SUM_W'(fct_rx.mult) << FCT_SHIFT);
      end
      if (refund_q.valid && 32'(refund_q.vc) == v) begin
        gained = gained + CREDIT_SUM_W'(refund_words);
      end
      spent = '0;
      if (take && 32'(grant.vc) == v) begin
        spent = CREDIT_SUM_W'(grant.len);
      end
      credit_clamp[v] = 1'b0;
      if (spent >= gained) begin
        credit_next[v] = '0;
      end else if (gained - spent > CREDIT_SUM_W'(CREDIT_MAX)) begin
        credit_next[v]  = CREDIT_MAX;
        credit_clamp[v] = 1'b1;
      end else begin
        credit_next[v] = CREDIT_W'(gained - spent);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (dll_reset) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_next;
    end
  end

  assign credit = credit_q;

  // RETRY BUFFER ROOM
  // Takes are at least three cycles apart, so at most one of the last three is subtracted.
  // That bridges the cycles before retry_free_words shows the new frame.
  logic [LEN_W-1:0] take_len_q1;
  logic [LEN_W-1:0] take_len_q2;
  logic [LEN_W-1:0] recent_len;
  logic [LEN_W-1:0] room_q;

  always_comb begin
    if (take) begin
      recent_len = grant.len;
    end else if (take_len_q1 != '0) begin
      recent_len = take_len_q1;
    end else begin
      recent_len = take_len_q2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_len_q1 <= '0;
      take_len_q2 <= '0;
      room_q      <= '0;
    end else begin
      take_len_q1 <= take ? grant.len : '0;
      take_len_q2 <= take_len_q1;
      if (retry_free_words <= ROOM_W'(recent_len)) begin
        room_q <= '0;
      end else begin
        room_q <= cap_frame(CREDIT_W'(retry_free_words - ROOM_W'(recent_len)));
      end
    end
  end

  // RECOMPUTE
  // A take, a slot mask change, dll_reset and a link that is down each mark the two
  // results already in the pipeline as stale, so a grant is never offered from counts that
  // the event has changed.
  logic squash;
  logic fresh_q;

  assign squash = take || mask_load || dll_reset || !link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= !squash;
    end
  end

  // STAGE A: ELIGIBILITY AND LENGTH
  logic [NV-1:0]            eligible_next;
  logic [NV-1:0][LEN_W-1:0] length_next;
  logic [NV-1:0][KEY_W-1:0] key_next;
  logic [NV-1:0]            eligible_q;
  logic [NV-1:0][LEN_W-1:0] length_q;
  logic [NV-1:0][KEY_W-1:0] key_q;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic [LEN_W-1:0] ready_len;
      logic [LEN_W-1:0] credit_len;
      logic [LEN_W-1:0] len;
      ready_len = '0;
      if (txb_words_ready[v] > held[v]) begin
        ready_len = cap_frame(txb_words_ready[v] - held[v]);
      end
      credit_len = cap_frame(credit_q[v]);
      len = (ready_len < credit_len) ? ready_len : credit_len;
      len = (len < room_q) ? len : room_q;
      eligible_next[v] = allowed[v] && len != '0;
      length_next[v] = len;
      // Offset binary, so a plain unsigned compare orders the signed counters.
      key_next[v] = {ctrl.priority_level[v], ~bandwidth[v][BW_W-1], bandwidth[v][BW_W-2:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
      length_q   <= '0;
      key_q      <= '0;
    end else begin
      eligible_q <= eligible_next;
      length_q   <= length_next;
      key_q      <= key_next;
    end
  end

  // STAGE B: PRECEDENCE
  // Every pair is compared at once. A VC wins when it beats every other eligible VC on
  // priority, then bandwidth credit, and otherwise has the lower number.
  logic [NV-1:0] winner;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      winner[v] = eligible_q[v];
      for (int u = 0; u < NV; u++) begin
        if (u < v && eligible_q[u] && key_q[u] >= key_q[v]) begin
          winner[v] = 1'b0;
        end
        if (u > v && eligible_q[u] && key_q[u] > key_q[v]) begin
          winner[v] = 1'b0;
        end
      end
    end
  end

  sdl_grant_t grant_next;
  sdl_grant_t grant_q;

  always_comb begin
    grant_next = '0;
    for (int v = 0; v < NV; v++) begin
      if (winner[v]) begin
        grant_next.vc  = grant_next.vc | VC_W'(v);
        grant_next.len = grant_next.len | length_q[v];
      end
    end
    grant_next.valid = (|winner) && fresh_q && !squash;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_next;
    end
  end

  assign grant = grant_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant.valid)
  else $error("sdl_mac: grant taken while not valid");

  a_grant_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant.valid |-> grant.len != '0 && 32'(grant.len) <= MAX_FRAME_WORDS)
  else $error("sdl_mac: grant length out of range");

  a_grant_vc :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> 32'(grant.vc) < NV)
  else $error("sdl_mac: grant for a VC that is not built");

  a_grant_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant.valid |-> CREDIT_W'(grant.len) <= credit_q[grant.vc])
  else $error("sdl_mac: grant beyond far-end credit");

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> slot_mask[grant.vc])
  else $error("sdl_mac: grant for a VC outside the current slot");

  a_no_regrant :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !grant.valid ##1 !grant.valid)
  else $error("sdl_mac: grant offered again before recomputation");

  a_one_hot_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner))
  else $error("sdl_mac: more than one arbitration winner");

  a_fct_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      fct_rx.valid && 32'(fct_rx.vc) >= NV && !take && !refund_q.valid && !dll_reset
      |-> credit_next == credit_q)
  else $error("sdl_mac: FCT for a VC that is not built changed the credit");

  a_refund_vc :
  assert property (@(posedge clk) disable iff (!rst_n) refund.valid |-> 32'(refund.vc) < NV)
  else $error("sdl_mac: refund for a VC that is not built");

  a_refund_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_q.valid |-> CREDIT_SUM_W'(refund_q.words) <= refund_open)
  else $error("sdl_mac: refund of words that were not granted");

  a_take_vc :
  assert property (@(posedge clk) disable iff (!rst_n) txb_take != '0 |-> 32'(txb_vc) < NV)
  else $error("sdl_mac: words taken from a VC that is not built");

  for (genvar v = 0; v < NV; v++) begin : g_count
    a_taken_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        words_vc_q != VC_W'(v) || CREDIT_W'(words_taken_q) <= untaken_q[v])
    else $error("sdl_mac: VC %0d took more words than it was granted", v);
  end

  // The far end announces at most 4095 words per VC, which the credit counter holds
  // without its clamp.
  for (genvar v = 0; v < NV; v++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_clamp[v])
    else $error("sdl_mac: credit of VC %0d above the 4095 words of its counter", v);
  end
`endif
`endif

endmodule
