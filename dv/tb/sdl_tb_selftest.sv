// Self-check of the reference model: every fault class must be reported, a clean run must not.
module sdl_tb_selftest;
  import sdl_tb_pkg::*;

  int unsigned failures = 0;

  function automatic sdl_tb_packet make_packet(input int unsigned length, input int unsigned salt,
                                               input bit errored);
    sdl_tb_packet packet = new();
    for (int i = 0; i < length; i++) packet.data.push_back(8'(i * 7 + salt));
    packet.errored  = errored;
    packet.complete = 1;
    return packet;
  endfunction

  function automatic sdl_tb_packet copy_packet(input sdl_tb_packet source);
    sdl_tb_packet packet = new();
    packet.data = source.data;
    packet.errored = source.errored;
    packet.complete = 1;
    return packet;
  endfunction

  // Sends four packets, delivers them through the given fault, and compares the error
  // count with the expectation.
  task automatic run_case(input string fault, input bit expect_errors);
    sdl_tb_stream stream = new({"selftest ", fault});
    sdl_tb_packet sent[4];
    sdl_tb_packet seen;
    int unsigned errors_before = error_count;
    for (int i = 0; i < 4; i++) begin
      sent[i] = make_packet(5 + 9 * i, i, i == 2);
      stream.push(sent[i]);
    end
    if (fault == "reset") stream.allow_loss();
    for (int i = 0; i < 4; i++) begin
      seen = copy_packet(sent[i]);
      case (fault)
        "drop": if (i == 1) continue;
        "duplicate": if (i == 1) stream.check(copy_packet(sent[i]));
        "corrupt": if (i == 1) seen.data[3] ^= 8'h10;
        "flag": if (i == 3) seen.errored = 1;
        "short": if (i == 1) void'(seen.data.pop_back());
        "reorder": seen = copy_packet(sent[i^1]);
        "reset": begin
          if (i == 0) continue;
          if (i == 1) begin
            repeat (3) void'(seen.data.pop_back());
            seen.errored = 1;
          end
        end
        "truncate_no_reset":
        if (i == 1) begin
          repeat (3) void'(seen.data.pop_back());
          seen.errored = 1;
        end
        default: ;
      endcase
      stream.check(seen);
    end
    stream.finish();
    if ((error_count != errors_before) != expect_errors) begin
      failures++;
      $display("SELFTEST FAULT: case %s gave %0d errors", fault, error_count - errors_before);
    end
  endtask

  initial begin
    run_case("none", 0);
    run_case("reset", 0);
    run_case("drop", 1);
    run_case("duplicate", 1);
    run_case("corrupt", 1);
    run_case("flag", 1);
    run_case("short", 1);
    run_case("reorder", 1);
    run_case("truncate_no_reset", 1);

    // CRC-16 of the ASCII string 123456789 from all ones is 29B1.
    begin
      automatic logic [15:0] crc = 16'hFFFF;
      automatic string text = "123456789";
      for (int i = 0; i < text.len(); i++) crc = frame_crc_bits(crc, 36'(text[i]), 8);
      if (crc != 16'h29B1) begin
        failures++;
        $display("SELFTEST FAULT: CRC-16 check value %04x", crc);
      end
    end

    if (failures == 0) $display("PASS selftest");
    else $display("FAIL selftest (%0d faults)", failures);
    $finish;
  end

endmodule
