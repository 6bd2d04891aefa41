// Transmit lane mask, link state and the data link reset rule.
module sdl_mlane_link
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  sdl_lane_stat_t [NL-1:0] lane_stat,
    input  logic                    far_mask_valid,  // good ALIGN column taken
    input  logic           [NL-1:0] far_mask,
    input  logic                    frame_accepted,
    output logic           [NL-1:0] tx_mask,
    output logic           [NL-1:0] tx_mask_next,
    output logic                    mask_update,     // tx_mask takes tx_mask_next at this edge
    output logic                    mask_change,
    output logic                    link_up,
    output logic                    dll_fresh,
    output logic                    dll_reset,
    output logic                    dll_reset_next,  // dll_reset at the next edge
    output logic                    link_restart,
    output logic                    ev_peer_reset
);

  // LANE STATUS
  logic [NL-1:0] active;
  logic [NL-1:0] far_active;
  logic [NL-1:0] far_fresh;

  for (genvar l = 0; l < NL; l++) begin : g_status
    assign active[l]     = lane_stat[l].state == LS_ACTIVE;
    assign far_active[l] = lane_stat[l].far_active;
    assign far_fresh[l]  = lane_stat[l].far_dll_fresh;
  end

  // MASK UPDATE
  // A lane named by an earlier far ALIGN and left out of the latest one is dropped and kept
  // out until it has been through initialization again. Lanes the far end never named are
  // left alone, because after a rejoin its periodic ALIGN can still carry the old mask.
  logic [NL-1:0] far_named;
  logic [NL-1:0] blocked;
  logic [NL-1:0] far_drop;
  logic [NL-1:0] keep;
  logic [NL-1:0] enter;
  logic          link_rise;
  logic          peer_fresh;
  logic          reset_dll;
  logic          up_before;

  assign far_drop       = far_mask_valid ? (far_named & ~far_mask) : '0;
  assign keep           = tx_mask & active & ~far_drop;
  assign enter          = ~tx_mask & active & far_active & ~blocked & ~far_drop;
  assign tx_mask_next   = keep | enter;
  assign mask_update    = tx_mask_next != tx_mask;

  // LINK EVENTS
  assign link_rise      = (|tx_mask_next) && !link_up;
  assign peer_fresh     = |(enter & far_fresh);
  assign reset_dll      = dll_fresh || peer_fresh;
  assign dll_reset_next = link_rise && reset_dll;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mask       <= '0;
      mask_change   <= 1'b0;
      far_named     <= '0;
      blocked       <= '0;
      link_up       <= 1'b0;
      up_before     <= 1'b0;
      dll_fresh     <= 1'b1;
      dll_reset     <= 1'b0;
      link_restart  <= 1'b0;
      ev_peer_reset <= 1'b0;
    end else begin
      tx_mask       <= tx_mask_next;
      mask_change   <= mask_update;
      far_named     <= active & (far_mask_valid ? far_mask : far_named);
      blocked       <= active & (blocked | far_drop);
      link_up       <= |tx_mask_next;
      dll_reset     <= dll_reset_next;
      link_restart  <= link_rise && !reset_dll && up_before;
      ev_peer_reset <= link_rise && peer_fresh;
      if (link_rise) begin
        up_before <= 1'b1;
      end
      if (frame_accepted) begin
        dll_fresh <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_mask_active :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_mask & ~$past(active)) == '0)
  else $error("sdl_mlane_link: transmit mask names a lane that was not Active");

  a_link_up_mask :
  assert property (@(posedge clk) disable iff (!rst_n) link_up == (|tx_mask))
  else $error("sdl_mlane_link: link_up disagrees with the transmit mask");

  a_change_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mask_change == (tx_mask != $past(tx_mask)))
  else $error("sdl_mlane_link: mask_change without a mask change");

  a_reset_or_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !(dll_reset && link_restart))
  else $error("sdl_mlane_link: dll_reset and link_restart together");

  a_reset_at_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dll_reset || link_restart) |-> link_up && !$past(
      link_up
  ))
  else $error("sdl_mlane_link: link event outside a link-up");

  a_fresh_clears_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(dll_fresh) |-> $past(frame_accepted))
  else $error("sdl_mlane_link: DLL-fresh flag cleared without an accepted frame");

  a_blocked_out :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_mask & blocked) == '0)
  else $error("sdl_mlane_link: blocked lane in the transmit mask");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
