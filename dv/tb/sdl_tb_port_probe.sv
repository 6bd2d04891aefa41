// Port-to-port latency and delivered payload of one direction.
module sdl_tb_port_probe #(
    parameter int unsigned NV = 2,
    parameter type axis_req_t = sdl_pkg::sdl_axis32_req_t,
    parameter type axis_rsp_t = sdl_pkg::sdl_axis_rsp_t,
    parameter real CLOCK_PERIOD_PS = 3200.0,
    parameter string NAME = "a_to_b"
) (
    // sending codec ports
    input logic src_clk,
    input axis_req_t [NV-1:0] s_axis_req,
    input axis_rsp_t [NV-1:0] s_axis_rsp,
    // receiving codec ports
    input logic dst_clk,
    input axis_req_t [NV-1:0] m_axis_req,
    input axis_rsp_t [NV-1:0] m_axis_rsp
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  // DELIVERED PAYLOAD
  longint unsigned bytes_delivered [NV];
  longint unsigned bytes_total = 0;

  initial foreach (bytes_delivered[v]) bytes_delivered[v] = 0;

  always @(posedge dst_clk) begin
    for (int v = 0; v < NV; v++) begin
      if (m_axis_req[v].tvalid === 1'b1 && m_axis_rsp[v].tready === 1'b1) begin
        bytes_delivered[v] += longint'($countones(m_axis_req[v].tkeep));
        bytes_total += longint'($countones(m_axis_req[v].tkeep));
      end
    end
  end

  // LATENCY
  // A sample runs from the edge that accepts a packet's tlast beat to the rise of tvalid
  // at the far port. Only packets sent one at a time on an idle VC give a sample, so
  // tvalid is low before the packet arrives.
  bit latency_enable = 0;
  time accept_time[NV];
  bit accept_pending[NV];
  int unsigned latency_samples = 0;
  real latency_max = 0.0;
  real latency_sum = 0.0;

  function automatic void latency_clear();
    latency_samples = 0;
    latency_max = 0.0;
    latency_sum = 0.0;
    foreach (accept_pending[v]) accept_pending[v] = 0;
  endfunction

  initial latency_clear();

  always @(posedge src_clk) begin
    for (int v = 0; v < NV; v++) begin
      if (latency_enable && s_axis_req[v].tvalid === 1'b1 && s_axis_rsp[v].tready === 1'b1 &&
          s_axis_req[v].tlast === 1'b1) begin
        accept_time[v] = $time;
        accept_pending[v] = 1;
      end
    end
  end

  for (genvar v = 0; v < NV; v++) begin : g_vc
    always @(posedge m_axis_req[v].tvalid) begin
      real cycles;
      if (accept_pending[v]) begin
        accept_pending[v] = 0;
        cycles = real'($time - accept_time[v]) / CLOCK_PERIOD_PS;
        latency_samples++;
        latency_sum += cycles;
        if (cycles > latency_max) latency_max = cycles;
      end
    end
  end

endmodule
