// Scoreboard of one direction: VC words, broadcasts and FCTs from the near end to the far end.
module tb_dll_scoreboard
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    parameter int unsigned NEAR_ID = 0,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input end_knobs_t near_knobs,

    input logic [MAX_VCS-1:0][31:0] near_committed,
    input sdl_bc_req_t near_bc_req,
    input logic near_bc_take,
    input sdl_fct_t near_fct_req,
    input logic near_fct_take,

    input sdl_word_t [DP-1:0] rxd_words,
    input logic [DP-1:0] rxd_valid,
    input logic [VC_W-1:0] rxd_vc,
    input sdl_bc_req_t bc_rx,
    input sdl_fct_t fct_rx,

    output logic [MAX_VCS-1:0][31:0] delivered,
    output logic [31:0] bc_delivered,
    output logic [31:0] bc_taken,
    output logic [31:0] fct_pending,
    output logic [31:0] lost_words,
    output logic [31:0] lost_bc
);

  sdl_fct_t fct_queue[$];
  logic reset_seen;

  always @(posedge clk or negedge rst_n) begin
    logic [MAX_VCS-1:0][31:0] next;
    sdl_word_t expected;
    sdl_bc_req_t item;
    sdl_fct_t f;
    int unsigned index;
    int unsigned v;
    logic [31:0] lost;

    if (!rst_n) begin
      delivered <= '0;
      bc_delivered <= '0;
      bc_taken <= '0;
      lost_words <= '0;
      lost_bc <= '0;
      fct_queue.delete();
      reset_seen <= 1'b0;
    end else begin
      next = delivered;

      // VC WORDS
      for (int j = 0; j < DP; j++) begin
        if (rxd_valid[j]) begin
          v = int'(rxd_vc);
          if (v >= NV) begin
            tb_error($sformatf("word delivered on VC %0d, which is not built", v));
          end else begin
            expected = payload_word(NEAR_ID, v, next[v]);
            if (rxd_words[j] != expected)
              tb_error(
                  $sformatf(
                  "VC %0d word %0d: delivered %h, expected %h", v, next[v], rxd_words[j], expected
                  ));
            if (next[v] >= near_committed[v])
              tb_error($sformatf(
                       "VC %0d word %0d delivered before its frame was committed", v, next[v]));
            next[v]++;
          end
        end
      end

      // BROADCASTS
      if (near_bc_take && near_bc_req.valid) bc_taken <= bc_taken + 1;
      if (bc_rx.valid) begin
        index = int'(bc_rx.data[23:0]);
        item  = bc_item(NEAR_ID, index);
        if (bc_rx.channel != item.channel || bc_rx.data != item.data) begin
          tb_error($sformatf(
                   "broadcast %h on channel %0d is not one that was sent", bc_rx.data, bc_rx.channel
                   ));
        end else begin
          if (index != bc_delivered)
            tb_error($sformatf("broadcast %0d delivered, expected %0d", index, bc_delivered));
          if (index >= bc_taken)
            tb_error($sformatf("broadcast %0d delivered before it was taken", index));
          bc_delivered <= 32'(index) + 1;
        end
        if (near_knobs.undelayed && bc_rx.delayed)
          tb_error($sformatf("broadcast %0d delivered with delayed set", index));
      end

      // FCTS
      if (near_fct_take && near_fct_req.valid && !dll_reset) fct_queue.push_back(near_fct_req);
      if (fct_rx.valid) begin
        if (fct_queue.size() == 0) begin
          tb_error($sformatf("FCT on VC %0d delivered that was not sent", fct_rx.vc));
        end else begin
          f = fct_queue.pop_front();
          if (fct_rx.vc != f.vc || fct_rx.mult != f.mult)
            tb_error($sformatf(
                     "FCT VC %0d x%0d delivered, expected VC %0d x%0d",
                     fct_rx.vc,
                     fct_rx.mult,
                     f.vc,
                     f.mult
                     ));
        end
      end

      // PEER RESET
      // Committed frames not yet delivered and broadcasts taken are flushed. The counts are
      // taken a cycle later, so that a commit in the cycle of the reset is included.
      reset_seen <= dll_reset;
      if (dll_reset) fct_queue.delete();
      if (reset_seen) begin
        lost = 0;
        for (int i = 0; i < MAX_VCS; i++) begin
          if (near_committed[i] > next[i]) begin
            lost += near_committed[i] - next[i];
            next[i] = near_committed[i];
          end
        end
        lost_words <= lost_words + lost;
        if (bc_taken > bc_delivered) begin
          lost_bc <= lost_bc + (bc_taken - bc_delivered);
          bc_delivered <= bc_taken;
        end
      end

      delivered <= next;
    end
  end

  assign fct_pending = 32'(fct_queue.size());

endmodule
