// Time-slot table, slot counter and slot timer.
module sdl_mac_slot
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NV = CFG.num_vcs
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       slot_tick,
    // verilator lint_off UNUSEDSIGNAL
    input  sdl_mac_ctrl_t              ctrl,        // only the slot fields are used here
    // verilator lint_on UNUSEDSIGNAL
    input  sdl_slot_wr_t               slot_wr,
    input  logic                       read,
    input  logic          [SLOT_W-1:0] read_index,
    output logic          [    NV-1:0] read_mask,   // entry of the read in the cycle before
    output logic                       mask_load,   // mask changes at the end of this cycle
    output logic          [SLOT_W-1:0] slot,
    output logic          [    NV-1:0] mask,
    output logic                       cut          // first cycle of a new slot
);

  localparam int unsigned PERIOD_W = $bits(ctrl.slot_period);

  logic                slot_external;
  logic [PERIOD_W-1:0] slot_period;

  assign slot_external = ctrl.slot_external;
  assign slot_period   = ctrl.slot_period;

  // TABLE
  logic [NV-1:0] table_q[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        table_q[s] <= '1;
      end
    end else if (slot_wr.valid) begin
      table_q[slot_wr.index] <= slot_wr.mask[NV-1:0];
    end
  end

  // READ PORT
  // A write in the cycle of the read is passed on, so that a read right behind a write to
  // the same entry returns the new mask. The port shows zero in every cycle after a cycle
  // without a read.
  logic [NV-1:0] read_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mask_q <= '0;
    end else if (!read) begin
      read_mask_q <= '0;
    end else if (slot_wr.valid && slot_wr.index == read_index) begin
      read_mask_q <= slot_wr.mask[NV-1:0];
    end else begin
      read_mask_q <= table_q[read_index];
    end
  end

  assign read_mask = read_mask_q;

  // TICK EDGE
  // The tick is registered once before the edge detector to keep the top-level input off
  // the slot counter path.
  logic tick_q;
  logic tick_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q      <= 1'b0;
      tick_last_q <= 1'b0;
    end else begin
      tick_q      <= slot_tick;
      tick_last_q <= tick_q;
    end
  end

  // TIMER
  // A period of zero stops the internal timer. The advance is registered to keep the
  // period compare off the grant squash path.
  logic [PERIOD_W-1:0] count_q;
  logic                timer_done;
  logic                advance_q;

  assign timer_done = slot_period != '0 && count_q >= slot_period - PERIOD_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      advance_q <= 1'b0;
    end else begin
      advance_q <= slot_external ? (tick_q && !tick_last_q) : timer_done;
      if (slot_external || timer_done) begin
        count_q <= '0;
      end else if (slot_period != '0) begin
        count_q <= count_q + PERIOD_W'(1);
      end
    end
  end

  // SLOT AND MASK
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_next;
  logic [    NV-1:0] mask_q;
  logic              cut_q;

  assign slot_next = advance_q ? slot_q + SLOT_W'(1) : slot_q;
  assign mask_load = advance_q || table_q[slot_q] != mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      mask_q <= '1;
      cut_q  <= 1'b0;
    end else begin
      slot_q <= slot_next;
      mask_q <= table_q[slot_next];
      cut_q  <= advance_q;
    end
  end

  assign slot = slot_q;
  assign mask = mask_q;
  assign cut  = cut_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_cut_moves_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> slot == $past(slot) + SLOT_W'(1))
  else $error("sdl_mac_slot: cut without a slot change");

  a_slot_moves_on_cut :
  assert property (@(posedge clk) disable iff (!rst_n) slot != $past(slot) |-> cut)
  else $error("sdl_mac_slot: slot changed without a cut");

  a_read_current :
  assert property (@(posedge clk) disable iff (!rst_n) read |=> read_mask == table_q[$past(
      read_index
  )])
  else $error("sdl_mac_slot: read port behind the table");

  a_read_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !read |=> read_mask == '0)
  else $error("sdl_mac_slot: read port not zero after a cycle without a read");
`endif
`endif

endmodule
