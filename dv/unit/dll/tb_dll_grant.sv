// Grant model of one end, kept to the rules that sdl_mac gives its neighbours.
module tb_dll_grant
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input logic link_up,
    input end_knobs_t knobs,

    input logic [MAX_VCS-1:0][31:0] written,
    input logic [MAX_VCS-1:0][31:0] committed,
    input logic [LEN_W+4:0] retry_free_words,
    input sdl_fct_t fct_rx,

    output sdl_grant_t grant,
    input logic grant_take,
    input sdl_vc_words_t refund,
    input sdl_vc_words_t frame_done,

    output logic [MAX_VCS-1:0][31:0] credit
);

  int unsigned open_words[MAX_VCS];  // granted and not yet reported
  int unsigned recent[3];  // retry space of the last takes, in words
  int unsigned blank;
  int unsigned next_vc;
  int unsigned pattern_index;
  logic [63:0] rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  function automatic int unsigned min2(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    sdl_grant_t next;
    int signed room;
    int unsigned cap;
    int unsigned avail;
    int unsigned len;
    int unsigned v;
    logic take;

    if (!rst_n) begin
      grant  <= '0;
      credit <= '0;
      for (int i = 0; i < MAX_VCS; i++) open_words[i] = 0;
      for (int i = 0; i < 3; i++) recent[i] = 0;
      blank = 2;
      next_vc = 0;
      pattern_index = 0;
      rng = mix64({32'h6a47, knobs.seed});
    end else begin
      take = grant_take && grant.valid;

      // NEXT GRANT
      // Worked out from the counts before this edge, so a report in this cycle only adds room.
      next = '0;
      if (knobs.pattern_len != 0) cap = int'(knobs.len_pattern[pattern_index%knobs.pattern_len]);
      else if (knobs.len_random) cap = 1 + draw(int'(knobs.len_cap));
      else cap = int'(knobs.len_cap);
      room = int'(retry_free_words) - int'(recent[0] + recent[1] + recent[2]);
      if (!take && blank == 0 && link_up && !dll_reset && draw(
              100
          ) < knobs.grant_pct && room > 0) begin
        for (int k = 1; k <= int'(NV); k++) begin
          v = (next_vc + k) % NV;
          avail = written[v] - committed[v] - open_words[v];
          len = min2(min2(MAX_FRAME_WORDS, cap), min2(avail, min2(credit[v], room)));
          if (!next.valid && len >= 1) begin
            next.valid = 1'b1;
            next.vc = VC_W'(v);
            next.len = LEN_W'(len);
          end
        end
        if (next.valid) next_vc = int'(next.vc);
      end
      grant <= next;
      if (blank > 0) blank--;

      // TAKE
      recent[2] = recent[1];
      recent[1] = recent[0];
      recent[0] = 0;
      if (grant_take && !grant.valid) tb_error("grant_take without a grant");
      if (take) begin
        open_words[grant.vc] += grant.len;
        recent[0] = ((int'(grant.len) + DP - 1) / DP) * DP;
        blank = 2;
        pattern_index++;
      end

      // REPORTS
      if (frame_done.valid)
        open_words[frame_done.vc] -= min2(open_words[frame_done.vc], frame_done.words);
      if (refund.valid) open_words[refund.vc] -= min2(open_words[refund.vc], refund.words);

      // CREDIT
      for (int i = 0; i < MAX_VCS; i++) begin
        logic [31:0] c;
        c = credit[i];
        if (take && grant.vc == i) c -= 32'(grant.len);
        if (refund.valid && refund.vc == i) c += 32'(refund.words);
        if (fct_rx.valid && fct_rx.vc == i) c += 32'(fct_rx.mult) * FCT_UNIT_WORDS;
        if (c > CFG.rx_vc_words)
          tb_error($sformatf("credit of VC %0d above the receive buffer", i));
        credit[i] <= c;
      end

      if (dll_reset) begin
        credit <= '0;
        grant  <= '0;
        for (int i = 0; i < MAX_VCS; i++) open_words[i] = 0;
        for (int i = 0; i < 3; i++) recent[i] = 0;
        blank = 2;
      end
    end
  end

endmodule
