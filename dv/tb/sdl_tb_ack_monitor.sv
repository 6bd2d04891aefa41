// Records the ACK and NACK numbers on one codec's transmit words, cycle by cycle.
module sdl_tb_ack_monitor #(
    parameter int unsigned NL = 1
) (
    input logic clk,
    input logic [NL-1:0] word_valid,
    input sdl_pkg::sdl_word_t [NL-1:0] word,
    input logic [NL-1:0] word_err
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;

  typedef struct {
    longint unsigned cycle;
    logic [SEQ_W-1:0] d_acked;  // D frames acknowledged by ACK words alone
    logic [SEQ_W-1:0] d_released;  // the same with NACK numbers counted
    logic [SEQ_W-1:0] b_acked;
  } ack_point_t;

  longint unsigned cycle = 0;
  ack_point_t points[$];
  ack_point_t latest = '{cycle: 0, d_acked: '1, d_released: '1, b_acked: '1};

  always @(posedge clk) begin
    bit changed;
    sdl_ack_param_t ack;
    sdl_nack_param_t nack;
    cycle++;
    changed = 0;
    for (int l = 0; l < NL; l++) begin
      if (word_valid[l] !== 1'b1 || word_err[l] || !is_cw(word[l])) continue;
      if (!cw_crc8_ok(word[l].data)) continue;
      if (cw_of(word[l].data) == CW_ACK) begin
        ack = cw_param(word[l].data);
        if (ack.space) latest.b_acked = ack.seq;
        else begin
          latest.d_acked = ack.seq;
          latest.d_released = ack.seq;
        end
        changed = 1;
      end else if (cw_of(word[l].data) == CW_NACK) begin
        nack = cw_param(word[l].data);
        latest.d_released = nack.last_d;
        changed = 1;
      end
    end
    if (changed) begin
      latest.cycle = cycle;
      points.push_back(latest);
      if (points.size() > 4096) void'(points.pop_front());
    end
  end

  // Acknowledgment state as the words sent up to a given cycle left it.
  function automatic ack_point_t as_of(input longint unsigned at_cycle);
    ack_point_t point = '{cycle: 0, d_acked: '1, d_released: '1, b_acked: '1};
    foreach (points[i]) begin
      if (points[i].cycle > at_cycle) break;
      point = points[i];
    end
    return point;
  endfunction

  function automatic logic [SEQ_W-1:0] d_acked_as_of(input longint unsigned at_cycle);
    ack_point_t point = as_of(at_cycle);
    return point.d_acked;
  endfunction

  function automatic logic [SEQ_W-1:0] d_released_as_of(input longint unsigned at_cycle);
    ack_point_t point = as_of(at_cycle);
    return point.d_released;
  endfunction

  function automatic logic [SEQ_W-1:0] b_acked_as_of(input longint unsigned at_cycle);
    ack_point_t point = as_of(at_cycle);
    return point.b_acked;
  endfunction

  // Numbering starts over after a data link reset, so older points are dropped.
  function automatic void forget();
    points.delete();
    latest = '{cycle: 0, d_acked: '1, d_released: '1, b_acked: '1};
  endfunction

endmodule
