// Transmit buffer model of one end: VC word streams shown to sdl_rtx, and its frame reports.
module tb_dll_txb
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    parameter int unsigned END_ID = 0,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input end_knobs_t knobs,

    input logic [VC_W-1:0] txb_vc,
    input logic [1:0] txb_take,
    output sdl_word_t [DP-1:0] txb_words,
    output logic [DP-1:0] txb_avail,
    input sdl_vc_words_t txb_commit,
    input logic txb_rollback_valid,
    input logic [VC_W-1:0] txb_rollback_vc,

    input sdl_grant_t grant,
    input logic grant_take,
    input sdl_vc_words_t refund,
    input sdl_vc_words_t frame_done,

    output logic [MAX_VCS-1:0][31:0] written,
    output logic [MAX_VCS-1:0][31:0] taken,
    output logic [MAX_VCS-1:0][31:0] committed,
    output logic [31:0] frames_open,
    output logic [31:0] frames_started
);

  typedef struct packed {
    logic [VC_W-1:0]  vc;
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] reported;
  } frame_t;

  frame_t frames[$];
  logic [MAX_VCS-1:0][1:0] hide;  // cycles a VC shows nothing after a rollback
  int unsigned chunk_left[MAX_VCS];
  int unsigned pause[MAX_VCS];
  logic [63:0] rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  // HEAD WORDS
  always_comb begin
    int unsigned v;
    int unsigned present;
    v = int'(txb_vc);
    txb_avail = '0;
    txb_words = '0;
    if (v < NV && hide[v] == 0) begin
      present = written[v] - taken[v];
      for (int j = 0; j < DP; j++) begin
        if (j < int'(present)) begin
          txb_avail[j] = 1'b1;
          txb_words[j] = payload_word(END_ID, v, taken[v] + 32'(j));
        end
      end
    end
  end

  // Match a frame_done or refund to the oldest open frame of its VC.
  function automatic void report(input sdl_vc_words_t r, input string what);
    int found;
    found = -1;
    for (int i = 0; i < frames.size(); i++) begin
      if (frames[i].vc == r.vc && found < 0) found = i;
    end
    if (found < 0) begin
      tb_error($sformatf("%s of %0d words on VC %0d with no frame open", what, r.words, r.vc));
      return;
    end
    if (int'(frames[found].reported) + int'(r.words) > int'(frames[found].len)) begin
      tb_error($sformatf(
               "%s of %0d words on VC %0d exceeds the frame length %0d (%0d reported)",
               what,
               r.words,
               r.vc,
               frames[found].len,
               frames[found].reported
               ));
      frames.delete(found);
      return;
    end
    frames[found].reported += r.words;
    if (frames[found].reported == frames[found].len) frames.delete(found);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic [MAX_VCS-1:0][31:0] w;
    logic [MAX_VCS-1:0][31:0] t;
    logic [MAX_VCS-1:0][31:0] c;
    logic [MAX_VCS-1:0][1:0] h;
    int unsigned shown;
    int unsigned promised;
    int unsigned room;
    int unsigned n;
    frame_t f;

    if (!rst_n) begin
      written <= '0;
      taken <= '0;
      committed <= '0;
      hide <= '0;
      frames.delete();
      frames_started <= '0;
      rng = mix64({32'h7b0f, knobs.seed, 8'(END_ID)});
      for (int v = 0; v < MAX_VCS; v++) begin
        chunk_left[v] = 0;
        pause[v] = 0;
      end
    end else begin
      w = written;
      t = taken;
      c = committed;
      for (int v = 0; v < MAX_VCS; v++) h[v] = (hide[v] != 0) ? hide[v] - 2'd1 : 2'd0;

      // TAKE
      shown = 0;
      for (int j = 0; j < DP; j++) shown += int'(txb_avail[j]);
      if (int'(txb_take) > shown)
        tb_error($sformatf("txb_take of %0d with %0d words shown on VC %0d", txb_take, shown, txb_vc
                 ));
      else if (txb_take != 0) t[txb_vc] += 32'(txb_take);

      // COMMIT AND ROLLBACK
      if ((txb_commit.valid || frame_done.valid) && txb_commit != frame_done)
        tb_error("txb_commit and frame_done differ");
      if (txb_commit.valid) begin
        if (committed[txb_commit.vc] + 32'(txb_commit.words) > taken[txb_commit.vc])
          tb_error($sformatf(
                   "txb_commit of %0d words on VC %0d beyond the words taken",
                   txb_commit.words,
                   txb_commit.vc
                   ));
        c[txb_commit.vc] += 32'(txb_commit.words);
      end
      if (txb_rollback_valid) begin
        if (txb_take != 0 && txb_vc == txb_rollback_vc)
          tb_error("take from a VC being rolled back");
        t[txb_rollback_vc] = c[txb_rollback_vc];
        h[txb_rollback_vc] = 2'd2;
      end

      // FRAME REPORTS
      if (grant_take) begin
        if (!grant.valid) begin
          tb_error("grant_take without grant.valid");
        end else begin
          // The grant model must never offer more words than the open frames leave.
          promised = 0;
          foreach (frames[i]) if (frames[i].vc == grant.vc) promised += int'(frames[i].len);
          if (int'(grant.len) + promised > int'(written[grant.vc] - committed[grant.vc]))
            tb_error(
                $sformatf(
                "grant model offered %0d words on VC %0d beyond the buffer", grant.len, grant.vc));
          f.vc = grant.vc;
          f.len = grant.len;
          f.reported = '0;
          frames.push_back(f);
          frames_started <= frames_started + 1;
        end
      end
      if (frame_done.valid) report(frame_done, "frame_done");
      if (refund.valid) report(refund, "refund");

      // PEER RESET
      if (dll_reset) begin
        for (int v = 0; v < MAX_VCS; v++) begin
          t[v] = c[v];
          h[v] = 2'd2;
        end
        frames.delete();
      end

      // SOURCES
      for (int v = 0; v < int'(NV); v++) begin
        room = CFG.tx_vc_words - 1 - (w[v] - c[v]);
        if (pause[v] > 0) begin
          pause[v]--;
        end else if (w[v] < 32'(knobs.words[v]) && room >= 2 * DP && draw(
                100
            ) < knobs.source_pct) begin
          n = 1 + draw(2 * DP);
          if (n > knobs.words[v] - w[v]) n = knobs.words[v] - w[v];
          w[v] += 32'(n);
          if (knobs.chunk != 0) begin
            if (chunk_left[v] <= n) begin
              chunk_left[v] = 1 + draw(knobs.chunk);
              pause[v] = 40 + draw(80);
            end else begin
              chunk_left[v] -= n;
            end
          end
        end
      end

      written <= w;
      taken <= t;
      committed <= c;
      hide <= h;
    end
  end

  assign frames_open = 32'(frames.size());

endmodule
