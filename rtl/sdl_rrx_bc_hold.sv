// Broadcast holding buffer: one entry per broadcast frame, released on a good END.
module sdl_rrx_bc_hold
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dll_reset,
    input  sdl_rrx_act_t [DP-1:0] act,
    input  logic         [DP-1:0] accept,
    output sdl_bc_req_t           bc_rx
);

  localparam int unsigned ENTRY_W = $clog2(BC_HOLD_ENTRIES);
  localparam int unsigned DATA_W = 8 * BC_BYTES / BC_WORDS;

  typedef logic [ENTRY_W:0] ptr_t;  // entry index plus wrap bit

  // POINTERS
  ptr_t                                                commit_q;
  ptr_t                                                commit_d;
  ptr_t                                                rd_q;

  // ENTRY TAGS
  logic           [BC_HOLD_ENTRIES-1:0][CHANNEL_W-1:0] tag_channel;
  logic           [BC_HOLD_ENTRIES-1:0]                tag_delayed;
  logic                                                tag_we;
  logic           [        ENTRY_W-1:0]                tag_entry;

  // WORD PORTS
  logic           [       BC_WORDS-1:0]                word_we;
  logic           [       BC_WORDS-1:0][   DATA_W-1:0] word_wdata;
  logic           [       BC_WORDS-1:0][   DATA_W-1:0] word_rdata;
  logic                                                drain;

  // Only some fields of each parameter struct are read here.
  // verilator lint_off UNUSEDSIGNAL
  sdl_sbf_param_t                                      sbf;
  // verilator lint_on UNUSEDSIGNAL

  // WRITE AND COMMIT
  // The open broadcast always fills the entry at the commit pointer. Its tag is written at the
  // start word but read only once the END has committed the entry.
  always_comb begin
    commit_d   = commit_q;
    word_we    = '0;
    word_wdata = '0;
    tag_we     = 1'b0;
    tag_entry  = '0;
    sbf        = '0;

    for (int j = 0; j < DP; j++) begin
      if (act[j].bc_open) begin
        sbf       = sdl_sbf_param_t'(cw_param(act[j].word.data));
        tag_we    = 1'b1;
        tag_entry = commit_d[ENTRY_W-1:0];
      end

      if (act[j].bc_pay) begin
        word_we[act[j].bc_index]    = 1'b1;
        word_wdata[act[j].bc_index] = act[j].word.data;
      end

      if (act[j].bc_end && accept[j]) begin
        commit_d = commit_d + 1'b1;
      end
    end
  end

  // WORD RAMS
  for (genvar w = 0; w < BC_WORDS; w++) begin : g_word
    sdl_ram_1r1w #(
        .DEPTH(BC_HOLD_ENTRIES),
        .WIDTH(DATA_W)
    ) u_word (
        .clk  (clk),
        .we   (word_we[w]),
        .waddr(commit_q[ENTRY_W-1:0]),
        .wdata(word_wdata[w]),
        .re   (drain),
        .raddr(rd_q[ENTRY_W-1:0]),
        .rdata(word_rdata[w])
    );
  end

  // DRAIN
  assign drain = rd_q != commit_q;
  assign bc_rx.data = word_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {commit_q, rd_q, bc_rx.valid, bc_rx.delayed, bc_rx.channel} <= '0;
    end else if (dll_reset) begin
      {commit_q, rd_q, bc_rx.valid, bc_rx.delayed, bc_rx.channel} <= '0;
    end else begin
      commit_q    <= commit_d;
      bc_rx.valid <= drain;
      if (drain) begin
        rd_q          <= rd_q + 1'b1;
        bc_rx.delayed <= tag_delayed[rd_q[ENTRY_W-1:0]];
        bc_rx.channel <= tag_channel[rd_q[ENTRY_W-1:0]];
      end
    end
  end

  // TAG FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_channel <= '0;
      tag_delayed <= '0;
    end else if (tag_we) begin
      tag_channel[tag_entry] <= sbf.channel;
      tag_delayed[tag_entry] <= sbf.delayed;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_pending_within_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ptr_t'(commit_q - rd_q)) <= BC_HOLD_ENTRIES)
  else $error("sdl_rrx_bc_hold: more committed broadcasts than entries");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      |word_we |-> 32'(ptr_t'(commit_q - rd_q)) < BC_HOLD_ENTRIES)
  else $error("sdl_rrx_bc_hold: broadcast written over one waiting to drain");

  // payload words go to the entry at commit_q, so no commit may come ahead of them in a beat
  for (genvar j = 1; j < DP; j++) begin : g_order
    a_no_commit_before_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        act[j].bc_pay |-> (accept & DP'((1 << j) - 1)) == '0)
    else $error("sdl_rrx_bc_hold: broadcast committed ahead of payload in one beat");
  end

  a_tag_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      tag_we |-> 32'(ptr_t'(commit_q - rd_q)) < BC_HOLD_ENTRIES)
  else $error("sdl_rrx_bc_hold: tag written over a broadcast waiting to drain");

  a_one_commit_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(accept) <= 1)
  else $error("sdl_rrx_bc_hold: two broadcasts committed in one beat");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
