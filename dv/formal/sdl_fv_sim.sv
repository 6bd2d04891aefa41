// Random stimulus for the proof harnesses, which runs their simulation twins in Verilator.
module sdl_fv_sim;
  import sdl_pkg::*;
  import sdl_lane_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam sdl_cfg_t CFG = SDL_CFG_SMALL;
  localparam int unsigned NV = CFG.num_vcs;
  localparam int unsigned EB_DATA_BITS = $bits(sdl_word_t);

  // CLOCKS AND RESET
  // The two elastic buffers see a write clock 100 ppm slower and 100 ppm faster than clk.
  logic clk = 1'b0;
  logic slow_clk = 1'b0;
  logic fast_clk = 1'b0;
  logic rst_n = 1'b0;

  always #1600 clk = ~clk;
  always #1600.16 slow_clk = ~slow_clk;
  always #1599.84 fast_clk = ~fast_clk;

  function automatic logic chance(input int unsigned one_in);
    return ($urandom % one_in) == 0;
  endfunction

  // DESKEW FIFO
  logic       deskew_flush = 1'b0;
  logic       deskew_push = 1'b0;
  logic [7:0] deskew_data = '0;
  logic       deskew_pop = 1'b0;
  logic       deskew_mark_first = 1'b0;
  logic       deskew_mark_second = 1'b0;

  sdl_fv_deskew #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_deskew (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (deskew_flush),
      .push       (deskew_push),
      .push_data  (deskew_data),
      .pop_request(deskew_pop),
      .mark_first (deskew_mark_first),
      .mark_second(deskew_mark_second)
  );

  always @(negedge clk) begin
    deskew_flush       <= chance(300);
    deskew_push        <= chance(2) || chance(3);
    deskew_data        <= 8'($urandom);
    deskew_pop         <= chance(2);
    deskew_mark_first  <= chance(6);
    deskew_mark_second <= chance(4);
  end

  // ELASTIC BUFFERS
  logic [1:0] eb_wr_clk;

  assign eb_wr_clk = {fast_clk, slow_clk};

  for (genvar b = 0; b < 2; b++) begin : g_eb
    logic                    write = 1'b0;
    logic [             3:0] flags = '0;
    logic [EB_DATA_BITS-1:0] data = '0;
    logic                    deliver = 1'b0;
    logic                    mark_first = 1'b0;
    logic                    mark_second = 1'b0;

    sdl_fv_eb #(
        .DATA_BITS(EB_DATA_BITS)
    ) u_eb (
        .wr_clk       (eb_wr_clk[b]),
        .rd_clk       (clk),
        .rst_n        (rst_n),
        .write_request(write),
        .wr_flags     (flags),
        .wr_data      (data),
        .deliver      (deliver),
        .mark_first   (mark_first),
        .mark_second  (mark_second)
    );

    always @(negedge eb_wr_clk[b]) begin
      write       <= !chance(8);
      flags       <= {chance(6), chance(32), chance(16), chance(16)};
      data        <= {$urandom, $urandom};
      mark_first  <= chance(5);
      mark_second <= chance(3);
    end

    always @(negedge clk) begin
      deliver <= !chance(4);
    end
  end

  // MAC
  sdl_fct_t                                mac_fct = '0;
  logic          [   NV-1:0][CREDIT_W-1:0] mac_ready = '0;
  logic          [LEN_W+4:0]               mac_retry_free = '0;
  logic                                    mac_take = 1'b0;
  sdl_vc_words_t                           mac_refund = '0;
  sdl_vc_words_t                           mac_done = '0;
  logic                                    mac_dll_reset = 1'b0;
  logic                                    mac_link_up = 1'b0;
  logic                                    mac_slot_tick = 1'b0;
  sdl_mac_ctrl_t                           mac_ctrl = '0;
  sdl_slot_wr_t                            mac_slot_wr = '0;

  sdl_fv_mac #(
      .CFG        (CFG),
      .BUFFER_RULE(1'b1)
  ) u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .fct_rx          (mac_fct),
      .txb_words_ready (mac_ready),
      .txb_take        (2'd0),
      .txb_vc          ('0),
      .retry_free_words(mac_retry_free),
      .take_request    (mac_take),
      .refund          (mac_refund),
      .frame_done      (mac_done),
      .dll_reset       (mac_dll_reset),
      .link_up         (mac_link_up),
      .slot_tick       (mac_slot_tick),
      .ctrl            (mac_ctrl),
      .slot_wr         (mac_slot_wr)
  );

  // Taken frames waiting for their report, oldest first. Every frame is reported in full
  // by frame_done, refund or both, and frames taken before dll_reset are dropped.
  sdl_vc_words_t open_frames[$];

  function automatic sdl_mac_ctrl_t random_ctrl();
    sdl_mac_ctrl_t ctrl;
    ctrl = '0;
    for (int v = 0; v < MAX_VCS; v++) begin
      ctrl.priority_level[v] = PRIO_W'($urandom % 2);
      ctrl.reservation[v]    = 8'($urandom);
      ctrl.bw_max[v]         = 16'($urandom % 4096);
      ctrl.bw_min[v]         = 16'(-int'($urandom % 4096) - 1);
      ctrl.under_time[v]     = 16'($urandom % 200);
    end
    ctrl.slot_external = chance(2);
    ctrl.slot_period   = 20'(8 + $urandom % 300);
    return ctrl;
  endfunction

  always @(negedge clk) begin
    sdl_vc_words_t report;
    sdl_fct_t      fct;
    int unsigned   room;
    int unsigned   mult;
    int unsigned   sent;
    logic          take_request;
    logic          dll_reset;

    // FCTs within the far receive buffer
    fct = '0;
    if (chance(6)) begin
      fct.vc = VC_W'($urandom % NV);
      room   = CFG.rx_vc_words - 32'(u_mac.model_q[fct.vc]) - 32'(u_mac.open_q[fct.vc]);
      if (u_mac.refund_q.valid && u_mac.refund_q.vc == fct.vc) begin
        room = room - 32'(u_mac.refund_q.words);
      end
      mult = 1 + $urandom % FCT_MAX_MULT;
      if (mult * FCT_UNIT_WORDS > room) begin
        mult = room / FCT_UNIT_WORDS;
      end
      fct.mult  = MULT_W'(mult);
      fct.valid = mult != 0;
    end
    mac_fct <= fct;

    for (int v = 0; v < NV; v++) begin
      mac_ready[v] <= CREDIT_W'($urandom % 200);
    end
    mac_retry_free <= (LEN_W + 5)'($urandom % 300);
    take_request = chance(2);
    dll_reset = chance(700);
    mac_take      <= take_request;
    mac_dll_reset <= dll_reset;
    mac_link_up   <= !chance(40);
    mac_slot_tick <= chance(30) ? !mac_slot_tick : mac_slot_tick;
    if (chance(3000) || mac_ctrl == '0) begin
      mac_ctrl <= random_ctrl();
    end
    mac_slot_wr.valid <= chance(200);
    mac_slot_wr.index <= SLOT_W'($urandom);
    mac_slot_wr.mask <= MAX_VCS'($urandom);

    // reports of earlier frames, then the frame taken at the coming edge
    mac_done <= '0;
    mac_refund <= '0;
    if (dll_reset || !rst_n) begin
      open_frames.delete();
    end else if (open_frames.size() != 0 && chance(4)) begin
      report = open_frames.pop_front();
      sent   = $urandom % (32'(report.words) + 1);
      if (sent != 0) begin
        mac_done <= '{valid: 1'b1, vc: report.vc, words: LEN_W'(sent)};
      end
      if (sent != 32'(report.words)) begin
        mac_refund <= '{valid: 1'b1, vc: report.vc, words: report.words - LEN_W'(sent)};
      end
    end
    if (take_request && u_mac.grant.valid && !dll_reset && rst_n) begin
      open_frames.push_back('{valid: 1'b1, vc: u_mac.grant.vc, words: u_mac.grant.len});
    end
  end

  // DATA RETRY PATH
  // The proof sizes: 3-bit numbers with a window of 3, and 2-bit numbers with a window of 1.
  localparam int unsigned RETRY_SEQ_BITS[2] = '{3, 2};
  localparam int unsigned RETRY_WINDOW[2] = '{3, 1};
  localparam int unsigned RETRY_DESCRIPTORS[2] = '{4, 2};

  for (genvar r = 0; r < 2; r++) begin : g_retry
    localparam int unsigned SEQ_BITS = RETRY_SEQ_BITS[r];

    logic                dll_reset = 1'b0;
    logic                mask_change = 1'b0;
    logic                grant = 1'b0;
    logic                grant_vc = 1'b0;
    logic                grant_long = 1'b0;
    logic                fct = 1'b0;
    logic                fct_vc = 1'b0;
    logic [         1:0] fct_mult = '0;
    logic                word_avail = 1'b0;
    logic [         1:0] word_data = '0;
    logic                slot_cut = 1'b0;
    logic [         1:0] slot_mask = '0;
    logic                nack = 1'b0;
    logic                nack_pol = 1'b0;
    logic [SEQ_BITS-1:0] nack_offset = '0;
    logic                ack = 1'b0;
    logic                ack_space = 1'b0;
    logic [SEQ_BITS-1:0] ack_offset = '0;
    logic                load = 1'b0;
    logic                take_word = 1'b0;
    logic                b_busy = 1'b0;
    logic [SEQ_BITS-1:0] track_seq = '0;
    logic                track_position = 1'b0;

    sdl_fv_retry #(
        .SEQ_BITS    (SEQ_BITS),
        .D_WINDOW    (RETRY_WINDOW[r]),
        .DESC_ENTRIES(RETRY_DESCRIPTORS[r])
    ) u_retry (
        .clk                (clk),
        .rst_n              (rst_n),
        .dll_reset          (dll_reset),
        .mask_change_request(mask_change),
        .grant_request      (grant),
        .grant_vc           (grant_vc),
        .grant_long         (grant_long),
        .fct_request        (fct),
        .fct_vc             (fct_vc),
        .fct_mult           (fct_mult),
        .word_avail         (word_avail),
        .word_data          (word_data),
        .slot_cut           (slot_cut),
        .slot_mask          (slot_mask),
        .nack_request       (nack),
        .nack_pol           (nack_pol),
        .nack_offset        (nack_offset),
        .ack_request        (ack),
        .ack_space          (ack_space),
        .ack_offset         (ack_offset),
        .load_request       (load),
        .word_request       (take_word),
        .b_busy             (b_busy),
        .track_seq          (track_seq),
        .track_position     (track_position)
    );

    // The tracked word is taken at each reset and DLL reset, so it changes every few
    // thousand cycles.
    always @(negedge clk) begin
      dll_reset      <= chance(3000);
      mask_change    <= chance(400);
      grant          <= chance(2);
      grant_vc       <= chance(2);
      grant_long     <= chance(2);
      fct            <= chance(6);
      fct_vc         <= chance(2);
      fct_mult       <= 2'($urandom);
      word_avail     <= !chance(4);
      word_data      <= 2'($urandom);
      slot_cut       <= chance(50);
      slot_mask      <= 2'($urandom);
      nack           <= chance(40);
      nack_pol       <= chance(2);
      nack_offset    <= SEQ_BITS'($urandom);
      ack            <= chance(8);
      ack_space      <= chance(8);
      ack_offset     <= SEQ_BITS'($urandom);
      load           <= !chance(5);
      take_word      <= !chance(5);
      b_busy         <= chance(10);
      track_seq      <= SEQ_BITS'($urandom);
      track_position <= chance(2);
    end
  end

  // RECEIVE DELIVERY
  // The proof sizes: 3-bit numbers with a window of 3, and 2-bit numbers with a window of 2.
  localparam int unsigned RRX_SEQ_BITS[2] = '{3, 2};
  localparam int unsigned RRX_WINDOW[2] = '{3, 2};

  for (genvar r = 0; r < 2; r++) begin : g_rrx
    logic       send = 1'b0;
    logic       new_frame = 1'b0;
    logic       idle_frame = 1'b0;
    logic       corrupt = 1'b0;
    logic       lose = 1'b0;
    logic       bad_crc = 1'b0;
    logic       link_restart = 1'b0;
    logic       rewind = 1'b0;
    logic       ack_send = 1'b0;
    logic       nack_send = 1'b0;
    logic       ack_deliver = 1'b0;
    logic       nack_deliver = 1'b0;
    logic       dll_reset = 1'b0;
    logic [3:0] fct_pattern = '0;
    logic [3:0] long_pattern = '0;

    sdl_fv_rrx #(
        .SEQ_BITS(RRX_SEQ_BITS[r]),
        .D_WINDOW(RRX_WINDOW[r])
    ) u_rrx (
        .clk               (clk),
        .rst_n             (rst_n),
        .dll_reset         (dll_reset),
        .fct_pattern       (fct_pattern),
        .long_pattern      (long_pattern),
        .send_request      (send),
        .new_frame_request (new_frame),
        .idle_frame_request(idle_frame),
        .corrupt           (corrupt),
        .lose              (lose),
        .bad_crc           (bad_crc),
        .link_restart      (link_restart),
        .rewind_request    (rewind),
        .ack_send_request  (ack_send),
        .nack_send_request (nack_send),
        .ack_deliver       (ack_deliver),
        .nack_deliver      (nack_deliver)
    );

    always @(negedge clk) begin
      send         <= !chance(4);
      new_frame    <= chance(2);
      idle_frame   <= chance(4);
      corrupt      <= chance(200);
      lose         <= chance(300);
      bad_crc      <= chance(100);
      link_restart <= chance(5000);
      rewind       <= chance(500);
      ack_send     <= chance(8);
      nack_send    <= chance(4);
      ack_deliver  <= chance(3);
      nack_deliver <= chance(3);
      dll_reset    <= chance(4000);
      fct_pattern  <= 4'($urandom) & 4'($urandom);
      long_pattern <= 4'($urandom);
    end
  end

  // RUN
  int unsigned seed;
  int unsigned resets;
  int unsigned deskew_checked;
  int unsigned eb_checked[2];
  int unsigned mac_takes;
  int unsigned retry_checked[2];
  int unsigned retry_resent[2];
  int unsigned retry_tracked[2];
  int unsigned retry_second[2];
  int unsigned retry_after_reuse[2];
  int unsigned rrx_delivered[2];
  int unsigned rrx_fct[2];
  int unsigned rrx_after_reset[2];
  int unsigned rrx_nack_checked[2];

  always @(posedge clk) begin
    if (rst_n) begin
      deskew_checked <= deskew_checked + 32'(u_deskew.first_out) + 32'(u_deskew.second_out);
      mac_takes <= mac_takes + 32'(u_mac.take);
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_retry_count
    always @(posedge clk) begin
      if (rst_n) begin
        retry_checked[r] <= retry_checked[r] + 32'(g_retry[r].u_retry.resent_payload);
        retry_resent[r] <= retry_resent[r] + 32'(g_retry[r].u_retry.resent_start);
        retry_tracked[r] <= retry_tracked[r] + 32'(g_retry[r].u_retry.resent_tracked);
        retry_second[r] <= retry_second[r] + 32'(g_retry[r].u_retry.nack_in_resend);
        retry_after_reuse[r] <= retry_after_reuse[r]
            + 32'(g_retry[r].u_retry.resent_start && g_retry[r].u_retry.reused_q);
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_rrx_count
    always @(posedge clk) begin
      if (rst_n) begin
        rrx_delivered[r] <= rrx_delivered[r] + 32'(g_rrx[r].u_rrx.rxd_valid[0]);
        rrx_fct[r] <= rrx_fct[r] + 32'(g_rrx[r].u_rrx.fct_rx.valid);
        rrx_after_reset[r] <= rrx_after_reset[r]
            + 32'(g_rrx[r].u_rrx.rxd_valid[0] && g_rrx[r].u_rrx.reset_seen_q);
        rrx_nack_checked[r] <= rrx_nack_checked[r] + 32'(g_rrx[r].u_rrx.nack_check);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_eb_count
    always @(posedge clk) begin
      if (rst_n) begin
        eb_checked[b] <= eb_checked[b] + 32'(g_eb[b].u_eb.first_out && g_eb[b].u_eb.rd_valid)
            + 32'(g_eb[b].u_eb.second_out && g_eb[b].u_eb.rd_valid);
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    deskew_checked = 0;
    eb_checked = '{0, 0};
    mac_takes = 0;
    retry_checked = '{0, 0};
    retry_resent = '{0, 0};
    retry_tracked = '{0, 0};
    retry_second = '{0, 0};
    retry_after_reuse = '{0, 0};
    rrx_delivered = '{0, 0};
    rrx_fct = '{0, 0};
    rrx_after_reset = '{0, 0};
    rrx_nack_checked = '{0, 0};
    resets = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (chance(20_000)) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        resets++;
      end
    end

    $display("deskew words checked %0d, elastic buffer words checked %0d and %0d, MAC takes %0d",
             deskew_checked, eb_checked[0], eb_checked[1], mac_takes);
    for (int r = 0; r < 2; r++) begin
      $display("retry at %0d-bit numbers: frames resent %0d, %0d of them after a wrap",
               RETRY_SEQ_BITS[r], retry_resent[r], retry_after_reuse[r]);
      $display("retry at %0d-bit numbers: words resent %0d, %0d checked against the tracked word",
               RETRY_SEQ_BITS[r], retry_checked[r], retry_tracked[r]);
      $display("retry at %0d-bit numbers: NACKs during a resend after a wrap %0d",
               RETRY_SEQ_BITS[r], retry_second[r]);
    end
    for (int r = 0; r < 2; r++) begin
      $display("receive at %0d-bit numbers: words delivered %0d, FCTs delivered %0d",
               RRX_SEQ_BITS[r], rrx_delivered[r], rrx_fct[r]);
      $display("receive at %0d-bit numbers: words delivered after a DLL reset %0d",
               RRX_SEQ_BITS[r], rrx_after_reset[r]);
      $display("receive at %0d-bit numbers: NACK times checked %0d", RRX_SEQ_BITS[r],
               rrx_nack_checked[r]);
    end
    $display("resets %0d", resets);
    if (deskew_checked < 1000 || eb_checked[0] < 1000 || eb_checked[1] < 1000 || mac_takes < 1000
        || retry_resent[0] < 1000 || retry_checked[0] < 1000 || retry_tracked[0] < 100
        || retry_second[0] < 100 || retry_resent[1] < 1000 || retry_checked[1] < 1000
        || retry_tracked[1] < 100 || retry_after_reuse[1] < 100) begin
      $display("FAIL sdl_fv_sim %0d: too few checks", seed);
    end else if (rrx_delivered[0] < 1000 || rrx_fct[0] < 100 || rrx_after_reset[0] < 100
        || rrx_nack_checked[0] < 100 || rrx_delivered[1] < 1000 || rrx_fct[1] < 100
        || rrx_after_reset[1] < 100 || rrx_nack_checked[1] < 100) begin
      $display("FAIL sdl_fv_sim %0d: too few checks", seed);
    end else begin
      $display("PASS sdl_fv_sim %0d", seed);
    end
    $finish;
  end

endmodule
