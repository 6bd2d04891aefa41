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

  localparam int unsigned OUTER = 0;
  localparam int unsigned BCAST = 1;

  // OPEN FRAMES
  typedef struct packed {
    sdl_rrx_frame_e kind;  // FRAME_NONE for a broadcast
    logic [15:0] param;
    logic [15:0] crc;
    logic bad;
  } open_t;

  typedef struct packed {
    logic open;
    logic pay;
    logic bad;
    logic close;
    sdl_rrx_frame_e kind;
  } step_t;

  localparam open_t OPEN_INIT = '{kind: FRAME_NONE, param: '0, crc: CRC16_INIT, bad: 1'b0};

  open_t [1:0] open_q;
  open_t [1:0] open_d;

  // WORD BY WORD
  // The END of word j compares against the CRC left by the words before it in the beat.
  always_comb begin
    logic         [15:0] param;
    step_t               step;
    sdl_rrx_end_t [ 1:0] frame_end;
    open_d = open_q;

    for (int j = 0; j < DP; j++) begin
      param = cw_param(act[j].word.data);
      for (int f = 0; f < 2; f++) begin
        if (f == OUTER) begin
          step = '{
              act[j].out_open,
              act[j].out_pay,
              act[j].out_bad,
              act[j].out_end,
              act[j].out_kind
          };
        end else begin
          step = '{act[j].bc_open, act[j].bc_pay, act[j].bc_bad, act[j].bc_end, FRAME_NONE};
        end
        if (step.open) begin
          open_d[f] = '{kind: step.kind, param: param, crc: act[j].crc_part, bad: 1'b0};
        end
        if (step.pay) begin
          open_d[f].crc = crc16_word(open_d[f].crc, '0) ^ act[j].crc_part;
        end
        if (step.bad) begin
          open_d[f].bad = 1'b1;
        end
        frame_end[f] = '0;
        if (step.close) begin
          frame_end[f].valid  = 1'b1;
          frame_end[f].bad    = open_d[f].bad;
          frame_end[f].crc_ok = open_d[f].crc == param;
          frame_end[f].kind   = open_d[f].kind;
          frame_end[f].param  = open_d[f].param;
        end
      end
      out_end[j] = frame_end[OUTER];
      bc_end[j]  = frame_end[BCAST];
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {OPEN_INIT, OPEN_INIT};
    end else if (dll_reset) begin
      open_q <= {OPEN_INIT, OPEN_INIT};
    end else begin
      open_q <= open_d;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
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
`endif

endmodule
