// Random stimulus for the receive harness with control words, broadcasts and link_up.
module sdl_fv_rrx_sim;
  import sdl_pkg::*;

  localparam int unsigned CYCLES = 200_000;

  // proof sizes of rrx and rrx_wrap
  localparam int unsigned SEQ_BITS[2] = '{3, 2};
  localparam int unsigned WINDOW[2] = '{3, 2};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1600 clk = ~clk;

  function automatic logic chance(input int unsigned one_in);
    return ($urandom % one_in) == 0;
  endfunction

  // COUNTS OF CASES CHECKED
  typedef enum int unsigned {
    COUNT_ACK,
    COUNT_NACK,
    COUNT_FULL,
    COUNT_FULL_ACK,
    COUNT_CRC8_NACK,
    COUNT_BROADCAST,
    COUNT_BROADCAST_NESTED,
    COUNT_CUT_END,
    COUNT_FALL_QUIET,
    COUNT_HELD_END,
    COUNT_HELD_OLD_END,
    COUNT_WORDS,
    COUNT_KINDS
  } count_e;

  int unsigned counts[2][COUNT_KINDS];

  // HARNESSES
  for (genvar r = 0; r < 2; r++) begin : g_rrx
    logic       send = 1'b0;
    logic       new_frame = 1'b0;
    logic       idle_frame = 1'b0;
    logic       corrupt = 1'b0;
    logic       bad_crc = 1'b0;
    logic       link_restart = 1'b0;
    logic       rewind = 1'b0;
    logic       hold = 1'b0;
    logic       ack_send = 1'b0;
    logic       nack_send = 1'b0;
    logic       ack_deliver = 1'b0;
    logic       nack_deliver = 1'b0;
    logic       dll_reset = 1'b0;
    logic [3:0] fct_pattern = '0;
    logic [3:0] long_pattern = '0;
    logic       control = 1'b0;
    logic [1:0] control_kind = '0;
    logic [7:0] control_param = '0;
    logic [7:0] control_crc = '0;
    logic       broadcast = 1'b0;
    logic       ack_b_send = 1'b0;
    logic       ack_b_deliver = 1'b0;
    logic       bc_exit = 1'b0;
    logic       link_up = 1'b1;

    sdl_fv_rrx #(
        .SEQ_BITS(SEQ_BITS[r]),
        .D_WINDOW(WINDOW[r]),
        .EXTENDED(1'b1)
    ) u_rrx (
        .clk               (clk),
        .rst_n             (rst_n),
        .dll_reset         (dll_reset),
        .fct_pattern       (fct_pattern),
        .long_pattern      (long_pattern),
        .send_request      (send),
        .new_frame_request (new_frame),
        .idle_frame_request(idle_frame),
        .corrupt           (corrupt),
        .lose              (1'b0),
        .bad_crc           (bad_crc),
        .link_restart      (link_restart),
        .rewind_request    (rewind),
        .hold_request      (hold),
        .ack_send_request  (ack_send),
        .nack_send_request (nack_send),
        .ack_deliver       (ack_deliver),
        .nack_deliver      (nack_deliver),
        .control_request   (control),
        .control_kind      (control_kind),
        .control_param     (control_param),
        .control_crc       (control_crc),
        .broadcast_request (broadcast),
        .ack_b_send_request(ack_b_send),
        .ack_b_deliver     (ack_b_deliver),
        .bc_exit_request   (bc_exit),
        .link_up           (link_up)
    );

    // One control word in eight carries a random CRC-8, the others a good one.
    always @(negedge clk) begin
      logic    [1:0] kind;
      logic    [7:0] param;
      logic    [7:0] low;
      sdl_cw_e       control_type;
      kind = 2'($urandom);
      param = 8'($urandom);
      control_type = kind == 2'd1 ? CW_NACK : kind == 2'd2 ? CW_FULL : CW_ACK;
      low = control_type == CW_FULL ? 8'h00 : {param[7], 7'(param[SEQ_BITS[r]-1:0])};

      send <= !chance(4);
      new_frame <= chance(2);
      idle_frame <= chance(4);
      corrupt <= chance(200);
      bad_crc <= chance(100);
      link_restart <= chance(5000);
      rewind <= chance(500);
      hold <= chance(2);
      ack_send <= chance(8);
      nack_send <= chance(4);
      ack_deliver <= chance(3);
      nack_deliver <= chance(3);
      dll_reset <= chance(4000);
      fct_pattern <= 4'($urandom) & 4'($urandom);
      long_pattern <= 4'($urandom);
      control <= chance(10);
      control_kind <= kind;
      control_param <= param;
      control_crc <= chance(8) ? 8'($urandom) : u_rrx.crc8_reference({low, cw_char(control_type)});
      broadcast <= chance(6);
      ack_b_send <= chance(8);
      ack_b_deliver <= chance(3);
      bc_exit <= chance(3);
      if (link_up) begin
        link_up <= !chance(800);
      end else begin
        link_up <= chance(20);
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        counts[r][COUNT_ACK] <= counts[r][COUNT_ACK] + 32'(u_rrx.ack_rx.valid);
        counts[r][COUNT_NACK] <= counts[r][COUNT_NACK] + 32'(u_rrx.nack_rx.valid);
        counts[r][COUNT_FULL] <= counts[r][COUNT_FULL] + 32'(u_rrx.full_rx);
        counts[r][COUNT_FULL_ACK] <= counts[r][COUNT_FULL_ACK]
            + 32'(u_rrx.full_owed_d_q && u_rrx.ack_sent.ack_d)
            + 32'(u_rrx.full_owed_b_q && u_rrx.ack_sent.ack_b);
        counts[r][COUNT_CRC8_NACK] <= counts[r][COUNT_CRC8_NACK] + 32'(u_rrx.crc8_nack_check);
        counts[r][COUNT_BROADCAST] <= counts[r][COUNT_BROADCAST] + 32'(u_rrx.bc_rx.valid);
        counts[r][COUNT_BROADCAST_NESTED] <= counts[r][COUNT_BROADCAST_NESTED]
            + 32'(u_rrx.nested_bc_end_q2 && u_rrx.ev.ev_frame_ok != '0);
        counts[r][COUNT_CUT_END] <= counts[r][COUNT_CUT_END] + 32'(u_rrx.cut_end_q2);
        counts[r][COUNT_FALL_QUIET] <= counts[r][COUNT_FALL_QUIET] + 32'(u_rrx.fall_quiet_q2);
        counts[r][COUNT_HELD_END] <= counts[r][COUNT_HELD_END] + 32'(u_rrx.held_end_q2);
        counts[r][COUNT_HELD_OLD_END] <= counts[r][COUNT_HELD_OLD_END]
            + 32'(u_rrx.held_end_q2 && u_rrx.held_old_q2);
        counts[r][COUNT_WORDS] <= counts[r][COUNT_WORDS] + 32'(u_rrx.rxd_valid[0]);
      end
    end
  end

  // RUN
  // Each case must be checked at least 50 times at each size, or the run fails.
  int unsigned seed;
  logic        enough;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < COUNT_KINDS; c++) begin
        counts[r][c] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (chance(20_000)) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    enough = 1'b1;
    for (int r = 0; r < 2; r++) begin
      $display("receive with control words at %0d-bit numbers: ACK %0d, NACK %0d, FULL %0d",
               SEQ_BITS[r], counts[r][COUNT_ACK], counts[r][COUNT_NACK], counts[r][COUNT_FULL]);
      $display(
          "receive with control words at %0d-bit numbers: ACKs owed to FULL %0d, CRC-8 NACK times %0d",
          SEQ_BITS[r], counts[r][COUNT_FULL_ACK], counts[r][COUNT_CRC8_NACK]);
      $display(
          "receive with broadcasts at %0d-bit numbers: delivered %0d, nested data frames accepted %0d, data words %0d",
          SEQ_BITS[r], counts[r][COUNT_BROADCAST], counts[r][COUNT_BROADCAST_NESTED],
          counts[r][COUNT_WORDS]);
      $display("receive with link_up at %0d-bit numbers: cut ENDs %0d, quiet falls %0d",
               SEQ_BITS[r], counts[r][COUNT_CUT_END], counts[r][COUNT_FALL_QUIET]);
      $display(
          "receive with frames held across a NACK at %0d-bit numbers: ENDs %0d, of the other polarity after the episode %0d",
          SEQ_BITS[r], counts[r][COUNT_HELD_END], counts[r][COUNT_HELD_OLD_END]);
      for (int c = 0; c < COUNT_KINDS; c++) begin
        if (counts[r][c] < 50) begin
          enough = 1'b0;
        end
      end
    end
    if (enough) begin
      $display("PASS sdl_fv_rrx_sim %0d", seed);
    end else begin
      $display("FAIL sdl_fv_rrx_sim %0d: too few checks", seed);
    end
    $finish;
  end

endmodule
