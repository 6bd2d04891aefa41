// Receive-side check that an aimed flip changed exactly the chosen line bits.
module sdl_tb_flip_check #(
    parameter string NAME = "flip check"
) (
    input logic rx_clk,
    input logic [19:0] rx_data,
    input longint unsigned cable_cycles,  // receive cycle count of the cable
    input int unsigned bit_offset,
    input bit invert,
    output int unsigned landed,
    output int unsigned missed
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned PHY_BITS = 20;
  localparam int unsigned SPAN = 4;  // transmit cycles one expectation can cover

  typedef struct {
    longint unsigned first_cycle;  // receive cycle that carries the first transmit cycle
    int unsigned cycles;
    logic [SPAN*PHY_BITS-1:0] sent;  // transmit line bits, first cycle in the low bits
    logic [SPAN*PHY_BITS-1:0] flips;  // line bits that must arrive inverted
    time sent_time;  // transmit edge that took the first cycle
  } expectation_t;

  expectation_t pending[$];
  logic [PHY_BITS-1:0] received[longint unsigned];

  bit trace = 0;

  initial begin
    trace  = $test$plusargs("RETRY_TRACE");
    landed = 0;
    missed = 0;
  end

  time one_way_time = 0;  // last measured, transmit edge to first receive sampling edge

  function automatic void expect_line(input longint unsigned first_cycle, input int unsigned cycles,
                                      input logic [SPAN*PHY_BITS-1:0] sent,
                                      input logic [SPAN*PHY_BITS-1:0] flips, input time sent_time);
    expectation_t item;
    item.first_cycle = first_cycle;
    item.cycles = cycles;
    item.sent = sent;
    item.flips = flips;
    item.sent_time = sent_time;
    pending.push_back(item);
  endfunction

  // Line bit b of receive cycle x sits at bit b + offset of rx_data in cycle x, or at bit
  // b + offset - 20 of the next cycle.
  function automatic logic [PHY_BITS-1:0] line_bits(input longint unsigned x);
    logic [2*PHY_BITS-1:0] joined;
    joined = {received[x+1], received[x]};
    return PHY_BITS'(joined >> bit_offset) ^ (invert ? '1 : '0);
  endfunction

  always @(posedge rx_clk) begin
    longint unsigned now;
    logic [SPAN*PHY_BITS-1:0] seen;
    logic [SPAN*PHY_BITS-1:0] difference;
    now = cable_cycles;
    if (now > 0) received[now-1] = rx_data;

    // The first cycle is sampled by the codec at the edge after it was put on rx_data.
    foreach (pending[i]) begin
      if (now == pending[i].first_cycle + 1) one_way_time = $time - pending[i].sent_time;
    end

    while (pending.size() > 0 && now >= pending[0].first_cycle + longint'(pending[0].cycles) + 1)
    begin
      seen = '0;
      for (int c = 0; c < pending[0].cycles; c++) begin
        seen[c*PHY_BITS+:PHY_BITS] = line_bits(pending[0].first_cycle + longint'(c));
      end
      difference = seen ^ pending[0].sent;
      if (difference == pending[0].flips) begin
        landed++;
        if (trace && pending[0].flips != 0) begin
          $display("[%0d ns] %s: sent %h received %h", $time / 1000, NAME, pending[0].sent, seen);
        end
      end else begin
        missed++;
        tb_error($sformatf(
                 "%s: receive cycle %0d differs from the sent line bits by %h, expected %h",
                 NAME,
                 pending[0].first_cycle,
                 difference,
                 pending[0].flips
                 ));
      end
      void'(pending.pop_front());
    end

    if (now >= 16 && received.exists(now - 16)) received.delete(now - 16);
  end

endmodule
