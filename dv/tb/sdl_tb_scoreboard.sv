// Reference model and scoreboard for one direction: packets per VC and broadcasts.
module sdl_tb_scoreboard #(
    parameter int unsigned NV = 2,
    parameter type axis_req_t = sdl_pkg::sdl_axis32_req_t,
    parameter type axis_rsp_t = sdl_pkg::sdl_axis_rsp_t,
    parameter type bc_req_t = sdl_pkg::sdl_bc_req_t,
    parameter type bc_rsp_t = sdl_pkg::sdl_bc_rsp_t,
    parameter string NAME = "a_to_b"
) (
    // sending codec ports
    input logic src_clk,
    input logic src_rst_n,
    input axis_req_t [NV-1:0] s_axis_req,
    input axis_rsp_t [NV-1:0] s_axis_rsp,
    input bc_req_t s_bc_req,
    input bc_rsp_t s_bc_rsp,
    // receiving codec ports
    input logic dst_clk,
    input logic dst_rst_n,
    input axis_req_t [NV-1:0] m_axis_req,
    input axis_rsp_t [NV-1:0] m_axis_rsp,
    input bc_req_t m_bc_req,
    input bc_rsp_t m_bc_rsp
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned BEAT_BYTES = $bits(s_axis_req[0].tkeep);

  sdl_tb_stream streams[NV];
  sdl_tb_bc_stream bc_stream;
  sdl_tb_packet sending[NV];
  sdl_tb_packet receiving[NV];

  // DELIVERY WATCH
  // Bytes and packet ends delivered per VC, to time the beat that completes a given point
  // of the stream.
  longint unsigned delivered_bytes[NV];
  longint unsigned delivered_ends[NV];
  bit watch_armed = 0;
  int unsigned watch_vc = 0;
  longint unsigned watch_bytes = 0;
  longint unsigned watch_ends = 0;
  time watch_time = 0;

  function automatic void watch_delivery(input int unsigned vc, input longint unsigned bytes,
                                         input longint unsigned ends);
    watch_vc = vc;
    watch_bytes = bytes;
    watch_ends = ends;
    watch_armed = 1;
  endfunction

  initial begin
    for (int v = 0; v < NV; v++) begin
      streams[v] = new($sformatf("%s vc%0d", NAME, v));
      sending[v] = null;
      receiving[v] = null;
      delivered_bytes[v] = 0;
      delivered_ends[v] = 0;
    end
    bc_stream = new($sformatf("%s broadcast", NAME));
  end

  // LOSS WINDOWS
  // A reset of either end lets every packet and broadcast not yet delivered be lost or
  // delivered cut short with an errored end. The test also calls this when the sending
  // end's lanes leave Active after a reset of the receiving end, because until then the
  // sending end keeps starting packets that its peer reset may discard.
  function automatic void allow_loss(input string reason);
    int unsigned count = 0;
    for (int v = 0; v < NV; v++) begin
      count += streams[v].expected.size();
      streams[v].allow_loss();
    end
    count += bc_stream.expected.size();
    bc_stream.allow_loss();
    tb_note($sformatf("%s: %0d items may be lost (%s)", NAME, count, reason));
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count = bc_stream.required_count();
    for (int v = 0; v < NV; v++) count += streams[v].required_count();
    return count;
  endfunction

  function automatic int unsigned delivered();
    int unsigned count = bc_stream.delivered_count;
    for (int v = 0; v < NV; v++) count += streams[v].delivered_count;
    return count;
  endfunction

  function automatic void finish();
    for (int v = 0; v < NV; v++) begin
      if (receiving[v] != null)
        tb_error($sformatf("%s vc%0d: packet without tlast at end", NAME, v));
      streams[v].finish();
    end
    bc_stream.finish();
  endfunction

  function automatic void take_beat(input axis_req_t beat, input sdl_tb_packet packet);
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (beat.tkeep[i]) packet.data.push_back(beat.tdata[8*i+:8]);
    end
    if (beat.tlast) begin
      packet.errored  = beat.tuser;
      packet.complete = 1;
    end
  endfunction

  // SENDING END
  always @(posedge src_clk) begin
    sdl_tb_broadcast item;
    if (src_rst_n === 1'b1) begin
      for (int v = 0; v < NV; v++) begin
        if (s_axis_req[v].tvalid === 1'b1 && s_axis_rsp[v].tready === 1'b1) begin
          if (sending[v] == null) begin
            sending[v] = new();
            sending[v].first_time = $time;
            streams[v].push(sending[v]);
          end
          take_beat(s_axis_req[v], sending[v]);
          if (s_axis_req[v].tlast) sending[v] = null;
        end
      end
      if (s_bc_req.valid === 1'b1 && s_bc_rsp.ready === 1'b1) begin
        item = new();
        item.channel = s_bc_req.channel;
        item.data = s_bc_req.data;
        bc_stream.push(item);
      end
    end
  end

  always @(negedge src_rst_n) begin
    for (int v = 0; v < NV; v++) begin
      if (sending[v] != null) begin
        sending[v].partial = 1;
        sending[v].complete = 1;
        sending[v] = null;
      end
    end
    allow_loss("sending end reset");
  end

  // RECEIVING END
  always @(posedge dst_clk) begin
    sdl_tb_broadcast item;
    if (dst_rst_n === 1'b1) begin
      for (int v = 0; v < NV; v++) begin
        if (m_axis_req[v].tvalid === 1'b1 && m_axis_rsp[v].tready === 1'b1) begin
          if (receiving[v] == null) receiving[v] = new();
          take_beat(m_axis_req[v], receiving[v]);
          delivered_bytes[v] += longint'($countones(m_axis_req[v].tkeep));
          if (m_axis_req[v].tlast) delivered_ends[v]++;
          if (watch_armed && watch_vc == v && delivered_bytes[v] >= watch_bytes &&
              delivered_ends[v] >= watch_ends) begin
            watch_armed = 0;
            watch_time  = $time;
          end
          if (m_axis_req[v].tlast) begin
            streams[v].check(receiving[v]);
            receiving[v] = null;
          end
        end
      end
      if (m_bc_req.valid === 1'b1 && m_bc_rsp.ready === 1'b1) begin
        item = new();
        item.channel = m_bc_req.channel;
        item.data = m_bc_req.data;
        item.delayed = m_bc_req.delayed;
        bc_stream.check(item);
      end
    end
  end

  always @(negedge dst_rst_n) begin
    allow_loss("receiving end reset");
    for (int v = 0; v < NV; v++) begin
      if (receiving[v] != null) begin
        receiving[v].cut = 1;
        streams[v].check(receiving[v]);
        receiving[v] = null;
      end
    end
  end

endmodule
