// Broadcast ports: transmit holding register and receive FIFO.
module sdl_vcb_bc
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n, // released one cycle before rst_n

    // transmit
    input  sdl_bc_req_t s_bc_req,
    output sdl_bc_rsp_t s_bc_rsp,
    output sdl_bc_req_t bc_req,
    input  logic        bc_take,
    input  logic        bc_room,    // B window has room in the next cycle
    output logic        bc_waiting, // a broadcast was refused in the last cycle

    // receive
    input  sdl_bc_req_t bc_rx,
    output logic        bc_exit,
    output sdl_bc_req_t m_bc_req,
    input  sdl_bc_rsp_t m_bc_rsp,

    input  logic       dll_reset,
    output logic       lost_valid,
    output logic [2:0] lost_count
);

  // The entry offered at the port survives a peer reset, so one entry more than the
  // broadcast window lets it wait without blocking a full window of new broadcasts.
  localparam int unsigned FIFO_DEPTH = BC_FIFO_DEPTH + 1;
  localparam int unsigned LOST_W = 3;

  if (CFG.num_vcs == 0) begin : g_cfg_check
    $error("sdl_vcb_bc: at least one VC is needed");
  end

  // TRANSMIT REGISTER
  sdl_bc_req_t hold_q;
  logic ready_q;
  logic tx_accept;

  assign tx_accept = s_bc_req.valid && ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      if (tx_accept) begin
        hold_q <= s_bc_req;
        hold_q.delayed <= 1'b0;
      end else if (bc_take) begin
        hold_q.valid <= 1'b0;
      end
    end
  end

  // Released one cycle before the rest, so ready is high from the first cycle out of reset.
  // The held broadcast counts against the B window. The port refuses while the window has
  // no room for it, because a broadcast held behind a full window waits about one round
  // trip for an ACK.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !tx_accept && (bc_take || !hold_q.valid) && bc_room;
    end
  end

  // refused broadcast, for the FULL condition
  logic waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= s_bc_req.valid && !ready_q;
    end
  end

  assign bc_waiting = waiting_q;

  always_comb begin
    s_bc_rsp = '0;
    s_bc_rsp.ready = ready_q;
  end

  assign bc_req = hold_q;

  // RECEIVE FIFO
  sdl_bc_req_t [FIFO_DEPTH-1:0] entry_q;
  sdl_bc_req_t [FIFO_DEPTH-1:0] payload_q;
  logic [FIFO_DEPTH-1:0] valid_q;
  logic [FIFO_DEPTH-1:0] stale_q;  // queued before a peer reset, never acknowledged
  sdl_bc_req_t [FIFO_DEPTH-1:0] entry_d;
  logic [FIFO_DEPTH-1:0] stale_d;
  logic rx_pop;
  logic rx_push;
  logic placed;
  logic exit_d;
  logic exit_q;
  logic [LOST_W-1:0] lost_d;
  logic lost_valid_q;
  logic [LOST_W-1:0] lost_count_q;

  assign rx_pop  = entry_q[0].valid && m_bc_rsp.ready;
  assign rx_push = bc_rx.valid;

  always_comb begin
    entry_d = entry_q;
    stale_d = stale_q;
    lost_d  = '0;
    exit_d  = rx_pop && !stale_q[0];

    // pop
    if (rx_pop) begin
      for (int i = 0; i < FIFO_DEPTH - 1; i++) begin
        entry_d[i] = entry_q[i+1];
        stale_d[i] = stale_q[i+1];
      end
      entry_d[FIFO_DEPTH-1] = '0;
      stale_d[FIFO_DEPTH-1] = 1'b0;
    end

    // push
    placed = 1'b0;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (rx_push && !placed && !entry_d[i].valid) begin
        entry_d[i] = bc_rx;
        stale_d[i] = 1'b0;
        placed = 1'b1;
      end
    end

    // Peer reset: the entry already offered stays and will not be acknowledged, the rest
    // of the queue is dropped and counted. A broadcast arriving in the same cycle counts as
    // queued before the reset.
    if (dll_reset) begin
      exit_d = 1'b0;
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (entry_d[i].valid && (i != 0 || rx_pop || !entry_q[0].valid)) begin
          lost_d = lost_d + LOST_W'(1);
        end
      end
      stale_d = '0;
      if (entry_q[0].valid && !rx_pop) begin
        stale_d[0] = 1'b1;
      end
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (i != 0 || !stale_d[0]) begin
          entry_d[i].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      stale_q <= '0;
      exit_q <= 1'b0;
      lost_valid_q <= 1'b0;
      lost_count_q <= '0;
    end else begin
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        valid_q[i] <= entry_d[i].valid;
      end
      stale_q <= stale_d;
      exit_q <= exit_d;
      lost_valid_q <= lost_d != '0;
      lost_count_q <= lost_d;
    end
  end

  // Payloads carry no reset: the valid bits say which entries hold data.
  always_ff @(posedge clk) begin
    payload_q <= entry_d;
  end

  always_comb begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      entry_q[i] = payload_q[i];
      entry_q[i].valid = valid_q[i];
    end
  end

  assign m_bc_req = entry_q[0];
  assign bc_exit = exit_q;
  assign lost_valid = lost_valid_q;
  assign lost_count = lost_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ready_q)
  else $error("sdl_vcb_bc: ready high while the port is in reset");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) tx_accept |-> !hold_q.valid)
  else $error("sdl_vcb_bc: broadcast accepted over a held one");

  a_refuse_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) !bc_room |=> !ready_q)
  else $error("sdl_vcb_bc: ready high after the B window reported no room");

  a_fifo_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ((valid_q + 1'b1) & valid_q) == '0)
  else $error("sdl_vcb_bc: receive FIFO has a hole");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> placed)
  else $error("sdl_vcb_bc: broadcast received with the FIFO full");

  a_stale_head :
  assert property (@(posedge clk) disable iff (!rst_n) (stale_q & ~1) == '0)
  else $error("sdl_vcb_bc: stale entry behind the head");

  a_m_bc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bc_req.valid && !m_bc_rsp.ready |=> m_bc_req.valid && $stable(
      m_bc_req
  ))
  else $error("sdl_vcb_bc: offered broadcast changed while waiting");

  a_bc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bc_req.valid && !bc_take |=> bc_req.valid && $stable(
      bc_req
  ))
  else $error("sdl_vcb_bc: transmit broadcast changed before it was taken");

  a_s_bc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bc_req.valid && !s_bc_rsp.ready |=> s_bc_req.valid && $stable(
      s_bc_req
  ))
  else $error("sdl_vcb_bc: source broadcast changed while waiting");
`endif
`endif

endmodule
