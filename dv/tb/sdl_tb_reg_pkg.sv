// Register map of sdl_mgmt as software sees it, with reset values and access rules.
package sdl_tb_reg_pkg;

  // OFFSETS
  localparam logic [11:0] CONFIG = 12'h000;
  localparam logic [11:0] IRQ_STATUS = 12'h004;
  localparam logic [11:0] IRQ_ENABLE = 12'h008;
  localparam logic [11:0] LINK_STATUS = 12'h00C;
  localparam logic [11:0] BUCKET = 12'h010;
  localparam logic [11:0] INIT_TIMEOUT = 12'h014;
  localparam logic [11:0] SLOT_CTRL = 12'h018;
  localparam logic [11:0] SLOT_PERIOD = 12'h01C;
  localparam logic [11:0] SLOT_STATUS = 12'h020;
  localparam logic [11:0] CRC_ERR = 12'h200;
  localparam logic [11:0] SEQ_ERR = 12'h204;
  localparam logic [11:0] FRAME_ERR = 12'h208;
  localparam logic [11:0] CODE_ERR = 12'h20C;
  localparam logic [11:0] STRIPE_ERR = 12'h210;
  localparam logic [11:0] ALIGN_ERR = 12'h214;
  localparam logic [11:0] NACK_TX = 12'h218;
  localparam logic [11:0] NACK_RX = 12'h21C;
  localparam logic [11:0] RETRY_TX = 12'h220;
  localparam logic [11:0] RETRY_RX = 12'h224;
  localparam logic [11:0] FRAMES_RESENT = 12'h228;
  localparam logic [11:0] FULL_TX = 12'h22C;
  localparam logic [11:0] FULL_RX = 12'h230;
  localparam logic [11:0] PEER_RESET = 12'h234;
  localparam logic [11:0] FRAMES_LOST = 12'h238;
  localparam logic [11:0] BC_LOST = 12'h23C;
  localparam logic [11:0] FRAMES_OK = 12'h240;

  function automatic logic [11:0] lane_ctrl(input int unsigned lane);
    return 12'h100 + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] lane_status(input int unsigned lane);
    return 12'h104 + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] lane_code_err(input int unsigned lane);
    return 12'h108 + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] lane_disp_err(input int unsigned lane);
    return 12'h10C + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] lane_bucket_ovf(input int unsigned lane);
    return 12'h110 + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] lane_los(input int unsigned lane);
    return 12'h114 + 12'(lane) * 12'h020;
  endfunction

  function automatic logic [11:0] credit_viol(input int unsigned vc);
    return 12'h280 + 12'(vc) * 12'h004;
  endfunction

  function automatic logic [11:0] qos_ctrl(input int unsigned vc);
    return 12'h300 + 12'(vc) * 12'h010;
  endfunction

  function automatic logic [11:0] bw_limit(input int unsigned vc);
    return 12'h304 + 12'(vc) * 12'h010;
  endfunction

  function automatic logic [11:0] under_time(input int unsigned vc);
    return 12'h308 + 12'(vc) * 12'h010;
  endfunction

  function automatic logic [11:0] vc_credit(input int unsigned vc);
    return 12'h30C + 12'(vc) * 12'h010;
  endfunction

  function automatic logic [11:0] slot_mask(input int unsigned slot);
    return 12'h400 + 12'(slot) * 12'h004;
  endfunction

  // FIELDS
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_PEER_RESET = 2;
  localparam int unsigned IRQ_RETRY = 3;
  localparam int unsigned IRQ_LANE_FAULT = 4;
  localparam int unsigned IRQ_CREDIT_VIOLATION = 5;
  localparam int unsigned IRQ_FRAMES_LOST = 6;
  localparam int unsigned IRQ_OVERUSE = 16;  // bit per VC
  localparam int unsigned IRQ_UNDERUSE = 24;  // bit per VC

  localparam int unsigned LANE_START = 0;
  localparam int unsigned AUTO_START = 1;
  localparam int unsigned RX_INVERTED = 4;
  localparam int unsigned FAR_ACTIVE = 5;
  localparam int unsigned FAR_DLL_FRESH = 6;

  localparam int unsigned LINK_UP = 0;
  localparam int unsigned DLL_FRESH = 1;

  // ACCESS KINDS
  typedef enum int {
    ACCESS_RO,  // writes ignored
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_COUNTER  // read-only, any write clears
  } sdl_tb_access_e;

  typedef struct {
    string name;
    logic [11:0] address;
    sdl_tb_access_e access;
    logic [31:0] reset_value;
    logic [31:0] writable;  // RW or W1C bits
    logic [31:0] defined;  // bits that can read as one
    bit live;  // hardware changes it, so only reset and rules can be checked
  } sdl_tb_register_t;

  // REGISTER MODEL
  class sdl_tb_reg_model;
    int unsigned lanes;
    int unsigned dp_words;
    int unsigned vcs;
    sdl_tb_register_t registers[$];
    int unsigned index_of[logic [11:0]];
    logic [31:0] mirror[logic [11:0]];  // RW registers as written

    function new(input int unsigned num_lanes, input int unsigned num_dp_words,
                 input int unsigned num_vcs);
      logic [31:0] vc_bits;
      logic [31:0] irq_bits;
      lanes = num_lanes;
      dp_words = num_dp_words;
      vcs = num_vcs;
      vc_bits = (32'd1 << vcs) - 1;
      irq_bits = 32'h0000_007F | (vc_bits << IRQ_OVERUSE) | (vc_bits << IRQ_UNDERUSE);

      add("CONFIG", CONFIG, ACCESS_RO, {20'd0, 4'(vcs), 4'(dp_words), 4'(lanes)}, '0, 32'h0000_0FFF,
          0);
      add("IRQ_STATUS", IRQ_STATUS, ACCESS_W1C, '0, irq_bits, irq_bits, 1);
      add("IRQ_ENABLE", IRQ_ENABLE, ACCESS_RW, '0, irq_bits, irq_bits, 0);
      add("LINK_STATUS", LINK_STATUS, ACCESS_RO, 32'h0000_0002, '0,
          32'h3 | (((32'd1 << lanes) - 1) << 8) | (((32'd1 << lanes) - 1) << 12), 1);
      add("BUCKET", BUCKET, ACCESS_RW, {4'd0, 12'd1024, 8'd31, 4'd0, 4'd4}, 32'h0FFF_FF0F,
          32'h0FFF_FF0F, 0);
      add("INIT_TIMEOUT", INIT_TIMEOUT, ACCESS_RW, 32'd8192, 32'h0000_FFFF, 32'h0000_FFFF, 0);
      add("SLOT_CTRL", SLOT_CTRL, ACCESS_RW, '0, 32'h1, 32'h1, 0);
      add("SLOT_PERIOD", SLOT_PERIOD, ACCESS_RW, 32'd31250, 32'h000F_FFFF, 32'h000F_FFFF, 0);
      add("SLOT_STATUS", SLOT_STATUS, ACCESS_RO, '0, '0, 32'h3F, 1);

      for (int unsigned l = 0; l < lanes; l++) begin
        add($sformatf("LANE_CTRL(%0d)", l), lane_ctrl(l), ACCESS_RW, 32'h1, 32'h3, 32'h3, 0);
        add($sformatf("LANE_STATUS(%0d)", l), lane_status(l), ACCESS_RO, '0, '0, 32'h0000_FF7F, 1);
        add_counter($sformatf("LANE_CODE_ERR(%0d)", l), lane_code_err(l));
        add_counter($sformatf("LANE_DISP_ERR(%0d)", l), lane_disp_err(l));
        add_counter($sformatf("LANE_BUCKET_OVF(%0d)", l), lane_bucket_ovf(l));
        add_counter($sformatf("LANE_LOS(%0d)", l), lane_los(l));
      end

      add_counter("CRC_ERR", CRC_ERR);
      add_counter("SEQ_ERR", SEQ_ERR);
      add_counter("FRAME_ERR", FRAME_ERR);
      add_counter("CODE_ERR", CODE_ERR);
      add_counter("STRIPE_ERR", STRIPE_ERR);
      add_counter("ALIGN_ERR", ALIGN_ERR);
      add_counter("NACK_TX", NACK_TX);
      add_counter("NACK_RX", NACK_RX);
      add_counter("RETRY_TX", RETRY_TX);
      add_counter("RETRY_RX", RETRY_RX);
      add_counter("FRAMES_RESENT", FRAMES_RESENT);
      add_counter("FULL_TX", FULL_TX);
      add_counter("FULL_RX", FULL_RX);
      add_counter("PEER_RESET", PEER_RESET);
      add_counter("FRAMES_LOST", FRAMES_LOST);
      add_counter("BC_LOST", BC_LOST);
      add_counter("FRAMES_OK", FRAMES_OK);

      for (int unsigned v = 0; v < vcs; v++)
        add_counter($sformatf("CREDIT_VIOL(%0d)", v), credit_viol(v));

      for (int unsigned v = 0; v < vcs; v++) begin
        add($sformatf("QOS_CTRL(%0d)", v), qos_ctrl(v), ACCESS_RW, {
            16'd0, 8'(256 / vcs), 5'd0, v == 0 ? 3'd7 : 3'd0}, 32'h0000_FF07, 32'h0000_FF07, 0);
        add($sformatf("BW_LIMIT(%0d)", v), bw_limit(v), ACCESS_RW, 32'h8000_7FFF, '1, '1, 0);
        add($sformatf("UNDER_TIME(%0d)", v), under_time(v), ACCESS_RW, 32'h0000_FFFF, 32'h0000_FFFF,
            32'h0000_FFFF, 0);
        add($sformatf("VC_CREDIT(%0d)", v), vc_credit(v), ACCESS_RO, '0, '0, 32'h0000_0FFF, 1);
      end

      for (int unsigned s = 0; s < 64; s++) begin
        add($sformatf("SLOT_MASK(%0d)", s), slot_mask(s), ACCESS_RW, vc_bits, vc_bits, vc_bits, 0);
      end
    endfunction

    function void add(input string name, input logic [11:0] address, input sdl_tb_access_e access,
                      input logic [31:0] reset_value, input logic [31:0] writable,
                      input logic [31:0] defined, input bit live);
      sdl_tb_register_t entry;
      entry.name = name;
      entry.address = address;
      entry.access = access;
      entry.reset_value = reset_value;
      entry.writable = writable;
      entry.defined = defined;
      entry.live = live;
      index_of[address] = registers.size();
      registers.push_back(entry);
      if (access == ACCESS_RW) mirror[address] = reset_value;
    endfunction

    function void add_counter(input string name, input logic [11:0] address);
      add(name, address, ACCESS_COUNTER, '0, '1, '1, 1);
    endfunction

    function bit mapped(input logic [11:0] address);
      return index_of.exists(address);
    endfunction

    function sdl_tb_register_t lookup(input logic [11:0] address);
      return registers[index_of[address]];
    endfunction

    function string name_of(input logic [11:0] address);
      if (!mapped(address)) return $sformatf("unmapped %03x", address);
      return registers[index_of[address]].name;
    endfunction

    function void reset();
      foreach (registers[i]) begin
        if (registers[i].access == ACCESS_RW)
          mirror[registers[i].address] = registers[i].reset_value;
      end
    endfunction

    // A write with byte strobes, as the register block must apply it to an RW register.
    function void write(input logic [11:0] address, input logic [31:0] data,
                        input logic [3:0] strobe);
      logic [31:0] bytes;
      sdl_tb_register_t entry;
      if (!mapped(address)) return;
      entry = lookup(address);
      if (entry.access != ACCESS_RW) return;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strobe[b]}};
      mirror[address] = (mirror[address] & ~(bytes & entry.writable)) |
          (data & bytes & entry.writable);
    endfunction

    // Expected read of a register whose value the model holds: RW registers and CONFIG.
    function logic [31:0] expected(input logic [11:0] address);
      sdl_tb_register_t entry = lookup(address);
      if (entry.access == ACCESS_RW) return mirror[address];
      return entry.reset_value;
    endfunction
  endclass

endpackage
