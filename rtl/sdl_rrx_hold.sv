// Data holding buffer: keeps the frame being received until its END is checked, then drains it.
module sdl_rrx_hold
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    dll_reset,
    input  sdl_rrx_act_t [  DP-1:0] act,
    input  logic         [  DP-1:0] accept,
    output sdl_word_t    [  DP-1:0] rxd_words,
    output logic         [  DP-1:0] rxd_valid,
    output logic         [VC_W-1:0] rxd_vc
);

  // A frame starts on a fresh row of DP words, so a row never holds words of two frames and
  // the drain needs no realignment.
  localparam int unsigned ROWS = MAX_FRAME_WORDS / DP + HOLD_SLACK_ROWS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned OFF_W = (DP > 1) ? $clog2(DP) : 1;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  typedef logic [ROW_W-1:0] row_t;

  function automatic row_t row_inc(input row_t row);
    return (row == LAST_ROW) ? '0 : row + 1'b1;
  endfunction

  // POINTERS
  row_t                                 wr_row_q;
  row_t                                 wr_row_d;
  logic           [OFF_W-1:0]           wr_off_q;
  logic           [OFF_W-1:0]           wr_off_d;
  row_t                                 commit_q;
  row_t                                 commit_d;
  row_t                                 rd_q;
  logic           [ VC_W-1:0]           vc_q;
  logic           [ VC_W-1:0]           vc_d;

  // ROW TAGS
  logic           [ ROWS-1:0][VC_W-1:0] tag_vc;
  logic           [ ROWS-1:0]           tag_single;  // only word 0 of the row is valid
  logic                                 tag_we;
  row_t                                 tag_row;
  logic                                 single_clear;
  row_t                                 single_row;

  // BANK PORTS
  logic           [   DP-1:0]           bank_we;
  row_t           [   DP-1:0]           bank_waddr;
  sdl_word_t      [   DP-1:0]           bank_wdata;
  logic                                 drain;
  // Only some fields of each parameter struct are read here.
  // verilator lint_off UNUSEDSIGNAL
  sdl_sdf_param_t                       sdf;
  // verilator lint_on UNUSEDSIGNAL

  // WRITE AND COMMIT
  always_comb begin
    wr_row_d     = wr_row_q;
    wr_off_d     = wr_off_q;
    commit_d     = commit_q;
    vc_d         = vc_q;
    bank_we      = '0;
    bank_waddr   = '0;
    bank_wdata   = '0;
    tag_we       = 1'b0;
    tag_row      = '0;
    single_clear = 1'b0;
    single_row   = '0;
    sdf          = '0;

    for (int j = 0; j < DP; j++) begin
      if (act[j].out_open) begin
        wr_row_d = commit_d;
        wr_off_d = '0;
        sdf      = sdl_sdf_param_t'(cw_param(act[j].word.data));
        vc_d     = sdf.vc;
      end

      if (act[j].out_pay) begin
        bank_we[wr_off_d]    = 1'b1;
        bank_waddr[wr_off_d] = wr_row_d;
        bank_wdata[wr_off_d] = act[j].word;
        if (wr_off_d == '0) begin
          tag_we  = 1'b1;
          tag_row = wr_row_d;
        end else begin
          single_clear = 1'b1;
          single_row   = wr_row_d;
        end
        if (32'(wr_off_d) == DP - 1) begin
          wr_off_d = '0;
          wr_row_d = row_inc(wr_row_d);
        end else begin
          wr_off_d = wr_off_d + 1'b1;
        end
      end

      if (act[j].out_end && accept[j]) begin
        commit_d = (wr_off_d != '0) ? row_inc(wr_row_d) : wr_row_d;
      end
    end
  end

  // BANKS
  for (genvar b = 0; b < DP; b++) begin : g_bank
    sdl_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .we   (bank_we[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b]),
        .re   (drain),
        .raddr(rd_q),
        .rdata(rxd_words[b])
    );
  end

  // DRAIN
  // One committed row per cycle, which keeps up with any mix of frames on the line.
  assign drain = rd_q != commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {wr_row_q, wr_off_q, commit_q, rd_q, vc_q, rxd_valid, rxd_vc} <= '0;
    end else if (dll_reset) begin
      {wr_row_q, wr_off_q, commit_q, rd_q, vc_q, rxd_valid, rxd_vc} <= '0;
    end else begin
      wr_row_q <= wr_row_d;
      wr_off_q <= wr_off_d;
      commit_q <= commit_d;
      vc_q     <= vc_d;
      if (drain) begin
        rd_q      <= row_inc(rd_q);
        rxd_valid <= tag_single[rd_q] ? DP'(1) : '1;
        rxd_vc    <= tag_vc[rd_q];
      end else begin
        rxd_valid <= '0;
      end
    end
  end

  // TAG FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_vc     <= '0;
      tag_single <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (tag_we && tag_row == row_t'(r)) begin
          tag_vc[r]     <= vc_d;
          tag_single[r] <= DP > 1 && !(single_clear && single_row == row_t'(r));
        end else if (single_clear && single_row == row_t'(r)) begin
          tag_single[r] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  function automatic int unsigned row_dist(input row_t ahead, input row_t behind);
    return (ahead >= behind) ? 32'(ahead) - 32'(behind) : 32'(ahead) + ROWS - 32'(behind);
  endfunction

  a_commit_within_rows :
  assert property (@(posedge clk) disable iff (!rst_n) row_dist(commit_q, rd_q) <= ROWS - 1)
  else $error("sdl_rrx_hold: committed rows past the buffer");

  a_commit_only_forward :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset) row_dist(
      commit_d, rd_q
  ) >= row_dist(
      commit_q, rd_q
  ))
  else $error("sdl_rrx_hold: commit pointer moved back");

  a_frame_fits :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset) row_dist(
      commit_d, commit_q
  ) <= MAX_FRAME_WORDS / DP)
  else $error("sdl_rrx_hold: committed frame longer than the maximum");

  for (genvar b = 0; b < DP; b++) begin : g_overrun
    // a write must land beyond every committed row not yet drained
    a_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n || dll_reset) bank_we[b] |-> row_dist(
        bank_waddr[b], rd_q
    ) >= row_dist(
        commit_q, rd_q
    ) && row_dist(
        bank_waddr[b], commit_q
    ) < ROWS - row_dist(
        commit_q, rd_q
    ))
    else $error("sdl_rrx_hold: write overran rows waiting to drain");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
