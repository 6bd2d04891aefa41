// Proof harness for the deskew FIFO: count, order and head latency.
module sdl_fv_deskew #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 2)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_request,
    input logic             mark_first,   // track the word pushed in this cycle
    input logic             mark_second
);

  logic               head_valid;
  logic [  WIDTH-1:0] head_data;
  logic [LEVEL_W-1:0] level;
  logic               overflow;
  logic               pop;

  assign pop = pop_request && head_valid;

  sdl_mlane_deskew #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .level     (level),
      .overflow  (overflow)
  );

  // WORD COUNT
  // The FIFO holds DEPTH words in the RAM and one more in the head register.
  logic               accept;
  logic [LEVEL_W-1:0] count_q;

  assign accept = push && !overflow && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + LEVEL_W'(accept) - LEVEL_W'(pop);
    end
  end

  // TRACKED WORDS
  // Two pushed words are marked, the second after the first. Each keeps the number of words
  // ahead of it, so it must reach the head in order and leave exactly once.
  typedef struct packed {
    logic               armed;
    logic [LEVEL_W-1:0] ahead;
    logic [WIDTH-1:0]   data;
  } track_t;

  track_t               first_q;
  track_t               second_q;
  logic   [LEVEL_W-1:0] ahead_now;
  logic                 take_first;
  logic                 take_second;
  logic                 first_out;
  logic                 second_out;

  assign ahead_now   = count_q - LEVEL_W'(pop);
  assign take_first  = accept && mark_first && !first_q.armed && !second_q.armed;
  assign take_second = accept && mark_second && first_q.armed && !second_q.armed;
  assign first_out   = pop && first_q.armed && first_q.ahead == '0;
  assign second_out  = pop && second_q.armed && second_q.ahead == '0;

  function automatic track_t advance(input track_t track);
    track_t result;
    result = track;
    if (pop && track.armed) begin
      if (track.ahead == '0) begin
        result.armed = 1'b0;
      end else begin
        result.ahead = track.ahead - LEVEL_W'(1);
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else if (flush) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      first_q  <= advance(first_q);
      second_q <= advance(second_q);
      if (take_first) begin
        first_q <= '{armed: 1'b1, ahead: ahead_now, data: push_data};
      end
      if (take_second) begin
        second_q <= '{armed: 1'b1, ahead: ahead_now, data: push_data};
      end
    end
  end

  // HEAD LATENCY
  logic [1:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (count_q != '0 && !head_valid && !flush) begin
      stall_q <= (stall_q == 2'd3) ? stall_q : stall_q + 2'd1;
    end else begin
      stall_q <= '0;
    end
  end

`ifdef FORMAL
  // PROPERTIES FOR THE PROOF
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_first_in_order : assert (!first_out || head_data == first_q.data);
      p_second_in_order : assert (!second_out || head_data == second_q.data);
      p_second_behind :
      assert (!(first_q.armed && second_q.armed) || second_q.ahead > first_q.ahead);
      p_tracked_held : assert (!second_q.armed || second_q.ahead < count_q);
      p_level : assert (level == count_q);
      p_overflow : assert (overflow == (push && !flush && count_q == LEVEL_W'(DEPTH + 1)));
      p_head_latency : assert (stall_q <= 2'd1);
    end
  end

  always_ff @(posedge clk) begin
    c_both_out :
    cover (rst_n && second_out && !first_q.armed && second_q.ahead == '0
        && count_q == LEVEL_W'(DEPTH + 1));
  end
`else
  // SIMULATION TWINS
  a_first_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) first_out |-> head_data == first_q.data);

  a_second_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) second_out |-> head_data == second_q.data);

  a_second_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_q.armed && second_q.armed |-> second_q.ahead > first_q.ahead);

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) second_q.armed |-> second_q.ahead < count_q);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == count_q);

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow == (push && !flush && count_q == LEVEL_W'(DEPTH + 1)));

  a_head_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q != '0 && !head_valid && !flush |=> head_valid || flush || count_q == '0);
`endif

endmodule
