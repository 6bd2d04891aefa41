// Frame checker: keeps start word parameters and running CRC-16 of the open frames and checks each END.
module sdl_rrx_frame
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
    output sdl_rrx_end_t [DP-1:0] out_end,
    output sdl_rrx_end_t [DP-1:0] bc_end
);

  // OPEN FRAMES
  sdl_rrx_frame_e        out_kind_q;
  sdl_rrx_frame_e        out_kind_d;
  logic           [15:0] out_param_q;
  logic           [15:0] out_param_d;
  logic           [15:0] out_crc_q;
  logic           [15:0] out_crc_d;
  logic                  out_bad_q;
  logic                  out_bad_d;
  logic           [15:0] bc_param_q;
  logic           [15:0] bc_param_d;
  logic           [15:0] bc_crc_q;
  logic           [15:0] bc_crc_d;
  logic                  bc_bad_q;
  logic                  bc_bad_d;

  logic           [15:0] param;

  // WORD BY WORD
  // The END of word j compares against the CRC left by the words before it in the beat.
  always_comb begin
    out_kind_d  = out_kind_q;
    out_param_d = out_param_q;
    out_crc_d   = out_crc_q;
    out_bad_d   = out_bad_q;
    bc_param_d  = bc_param_q;
    bc_crc_d    = bc_crc_q;
    bc_bad_d    = bc_bad_q;
    param       = '0;

    for (int j = 0; j < DP; j++) begin
      out_end[j] = '0;
      bc_end[j]  = '0;
      param      = cw_param(act[j].word.data);

      // outer frame
      if (act[j].out_open) begin
        out_kind_d  = act[j].out_kind;
        out_param_d = param;
        out_crc_d   = act[j].crc_part;
        out_bad_d   = 1'b0;
      end
      if (act[j].out_pay) begin
        out_crc_d = crc16_word(out_crc_d, '0) ^ act[j].crc_part;
      end
      if (act[j].out_bad) begin
        out_bad_d = 1'b1;
      end
      if (act[j].out_end) begin
        out_end[j].valid  = 1'b1;
        out_end[j].bad    = out_bad_d;
        out_end[j].crc_ok = out_crc_d == param;
        out_end[j].kind   = out_kind_d;
        out_end[j].param  = out_param_d;
      end

      // broadcast frame
      if (act[j].bc_open) begin
        bc_param_d = param;
        bc_crc_d   = act[j].crc_part;
        bc_bad_d   = 1'b0;
      end
      if (act[j].bc_pay) begin
        bc_crc_d = crc16_word(bc_crc_d, '0) ^ act[j].crc_part;
      end
      if (act[j].bc_bad) begin
        bc_bad_d = 1'b1;
      end
      if (act[j].bc_end) begin
        bc_end[j].valid  = 1'b1;
        bc_end[j].bad    = bc_bad_d;
        bc_end[j].crc_ok = bc_crc_d == param;
        bc_end[j].kind   = FRAME_NONE;
        bc_end[j].param  = bc_param_d;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_kind_q  <= FRAME_NONE;
      out_param_q <= '0;
      out_crc_q   <= CRC16_INIT;
      out_bad_q   <= 1'b0;
      bc_param_q  <= '0;
      bc_crc_q    <= CRC16_INIT;
      bc_bad_q    <= 1'b0;
    end else if (dll_reset) begin
      out_kind_q  <= FRAME_NONE;
      out_param_q <= '0;
      out_crc_q   <= CRC16_INIT;
      out_bad_q   <= 1'b0;
      bc_param_q  <= '0;
      bc_crc_q    <= CRC16_INIT;
      bc_bad_q    <= 1'b0;
    end else begin
      out_kind_q  <= out_kind_d;
      out_param_q <= out_param_d;
      out_crc_q   <= out_crc_d;
      out_bad_q   <= out_bad_d;
      bc_param_q  <= bc_param_d;
      bc_crc_q    <= bc_crc_d;
      bc_bad_q    <= bc_bad_d;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar j = 0; j < DP; j++) begin : g_checks
    a_end_has_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_end[j].valid |-> out_end[j].kind != FRAME_NONE)
    else $error("sdl_rrx_frame: END of an outer frame that was never opened");

    a_one_end_per_word :
    assert property (@(posedge clk) disable iff (!rst_n) !(out_end[j].valid && bc_end[j].valid))
    else $error("sdl_rrx_frame: one END closed two frames");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
