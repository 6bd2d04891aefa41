// APB4 register block: lane, link and QoS control, counters, slot table and interrupt.
module sdl_mgmt
  import sdl_pkg::*;
  import sdl_mgmt_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter type apb_req_t = sdl_apb_req_t,
    parameter type apb_rsp_t = sdl_apb_rsp_t,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned NV = CFG.num_vcs
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  apb_req_t                                   apb_req,          // pprot is not checked
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                                   apb_rsp,
    output sdl_lane_ctrl_t [     NL-1:0]               lane_ctrl,
    output sdl_mac_ctrl_t                              mac_ctrl,
    output sdl_slot_wr_t                               slot_wr,
    output logic                                       slot_read,
    output logic           [ SLOT_W-1:0]               slot_read_index,
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [MAX_VCS-1:0]               slot_read_mask,   // VCs above NV read zero
    // verilator lint_on UNUSEDSIGNAL
    input  sdl_lane_stat_t [     NL-1:0]               lane_stat,
    input  sdl_link_stat_t                             link_stat,
    input  sdl_rtx_ev_t                                rtx_ev,
    input  sdl_rrx_ev_t                                rrx_ev,
    input  sdl_mac_stat_t                              mac_stat,
    input  sdl_vcb_ev_t                                vcb_ev,
    input  logic           [     NV-1:0][CREDIT_W-1:0] credit,
    output logic                                       irq
);

  localparam int unsigned DATA_W = MGMT_DATA_W;
  localparam int unsigned ADDR_W = MGMT_ADDR_W;
  localparam int unsigned LANE_SEL_W = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned VC_SEL_W = (NV > 1) ? $clog2(NV) : 1;

  localparam int unsigned TIMEOUT_W = $bits(lane_ctrl[0].init_timeout);
  localparam int unsigned PERIOD_W = $bits(mac_ctrl.slot_period);
  localparam int unsigned TIME_W = $bits(mac_ctrl.under_time[0]);

  // RESET VALUES AND WRITABLE BITS
  localparam int unsigned SHARE_UNITS = 256;  // reservations are in 1/256 of the link
  localparam int unsigned RESERVATION_MAX = 255;
  localparam logic [7:0] RESERVATION_RESET =
      8'((SHARE_UNITS / NV > RESERVATION_MAX) ? RESERVATION_MAX : SHARE_UNITS / NV);

  localparam bucket_reg_t BUCKET_RESET = '{inc: 4'd4, limit: 8'd31, leak: 12'd1024, default: '0};
  localparam bucket_reg_t BUCKET_WRITABLE = '{inc: '1, limit: '1, leak: '1, default: '0};
  localparam logic [TIMEOUT_W-1:0] INIT_TIMEOUT_RESET = TIMEOUT_W'(8192);
  localparam logic [PERIOD_W-1:0] SLOT_PERIOD_RESET = PERIOD_W'(31250);  // 100 us
  localparam lane_ctrl_reg_t LANE_CTRL_RESET = '{lane_start: 1'b1, default: '0};
  localparam qos_ctrl_reg_t QOS_CTRL_RESET = '{reservation: RESERVATION_RESET, default: '0};
  localparam qos_ctrl_reg_t QOS_CTRL_VC0_RESET = '{
      reservation: RESERVATION_RESET,
      priority_level: '1,
      default: '0
  };
  localparam qos_ctrl_reg_t QOS_CTRL_WRITABLE = '{
      reservation: '1,
      priority_level: '1,
      default: '0
  };
  localparam bw_limit_reg_t BW_LIMIT_RESET = '{bw_max: 16'h7FFF, bw_min: 16'h8000};
  localparam logic [TIME_W-1:0] UNDER_TIME_RESET = '1;
  localparam irq_reg_t IRQ_DEFINED = irq_defined(NV);

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] old_value,
                                              input logic [DATA_W-1:0] new_value,
                                              input logic [DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // APB ACCESS
  logic              setup;
  logic              write;
  logic [DATA_W-1:0] write_data_q;
  logic [DATA_W-1:0] write_mask_q;
  logic              pready_q;

  // Read data and the error flag are sampled before the access phase completes, in the
  // setup phase or in the wait cycle that follows reset.
  assign setup = apb_req.psel && !(apb_req.penable && pready_q);
  assign write = apb_req.psel && apb_req.penable && pready_q && apb_req.pwrite;

  // DECODE
  typedef struct packed {
    logic                  hit_global;
    logic                  hit_lane;
    logic                  hit_link_counter;
    logic                  hit_violation;
    logic                  hit_qos;
    logic                  hit_slot;
    logic [3:0]            block;
    logic [5:0]            global_reg;
    logic [2:0]            lane_index;
    logic [LANE_SEL_W-1:0] lane_sel;
    logic [2:0]            lane_reg;
    logic                  link_upper;
    logic [4:0]            link_index;
    logic [VC_SEL_W-1:0]   violation_sel;
    logic [3:0]            qos_vc;
    logic [VC_SEL_W-1:0]   vc_sel;
    logic [1:0]            qos_reg;
    logic [SLOT_W-1:0]     slot_index;
  } decode_t;

  function automatic decode_t decode_address(input logic [ADDR_W-1:0] address);
    decode_t d;
    logic    aligned;
    aligned = address[1:0] == 2'b00;
    d.block = address[11:8];
    d.global_reg = address[7:2];
    d.lane_index = address[7:5];
    d.lane_sel = d.lane_index[LANE_SEL_W-1:0];
    d.lane_reg = address[4:2];
    d.link_upper = address[7];
    d.link_index = address[6:2];
    d.violation_sel = d.link_index[VC_SEL_W-1:0];
    d.qos_vc = address[7:4];
    d.vc_sel = d.qos_vc[VC_SEL_W-1:0];
    d.qos_reg = address[3:2];
    d.slot_index = address[7:2];
    d.hit_global = aligned && d.block == BLOCK_GLOBAL && d.global_reg <= REG_SLOT_STATUS;
    d.hit_lane = aligned && d.block == BLOCK_LANE && 32'(d.lane_index) < NL
              && d.lane_reg <= LANE_LOS;
    d.hit_link_counter = aligned && d.block == BLOCK_LINK && !d.link_upper
                      && 32'(d.link_index) < LINK_COUNTERS;
    d.hit_violation = aligned && d.block == BLOCK_LINK && d.link_upper && 32'(d.link_index) < NV;
    d.hit_qos = aligned && d.block == BLOCK_QOS && 32'(d.qos_vc) < NV;
    d.hit_slot = aligned && d.block == BLOCK_SLOT;
    return d;
  endfunction

  // The read side decodes the live address. Writes use the decode and data registered in
  // the setup phase, which keeps the APB inputs off the register update paths.
  decode_t decode;
  // verilator lint_off UNUSEDSIGNAL
  decode_t target_q;  // writes need only part of the decode
  // verilator lint_on UNUSEDSIGNAL
  logic    hit;

  assign decode = decode_address(apb_req.paddr);
  assign hit = decode.hit_global || decode.hit_lane || decode.hit_link_counter
            || decode.hit_violation || decode.hit_qos || decode.hit_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q     <= '0;
      write_data_q <= '0;
      write_mask_q <= '0;
    end else if (setup) begin
      target_q     <= decode;
      write_data_q <= apb_req.pwdata;
      for (int b = 0; b < DATA_W / 8; b++) begin
        write_mask_q[8*b+:8] <= {8{apb_req.pstrb[b]}};
      end
    end
  end

  logic write_global;
  logic write_lane_ctrl;
  logic write_qos;
  logic write_slot;

  assign write_global = write && target_q.hit_global;
  assign write_lane_ctrl = write && target_q.hit_lane && target_q.lane_reg == LANE_CTRL;
  assign write_qos = write && target_q.hit_qos;
  assign write_slot = write && target_q.hit_slot;

  // GLOBAL REGISTERS
  bucket_reg_t                 bucket_q;
  logic        [TIMEOUT_W-1:0] init_timeout_q;
  logic                        slot_external_q;
  logic        [ PERIOD_W-1:0] slot_period_q;
  irq_reg_t                    irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q        <= BUCKET_RESET;
      init_timeout_q  <= INIT_TIMEOUT_RESET;
      slot_external_q <= 1'b0;
      slot_period_q   <= SLOT_PERIOD_RESET;
      irq_enable_q    <= '0;
    end else if (write_global) begin
      unique case (target_q.global_reg)
        REG_IRQ_ENABLE: begin
          irq_enable_q <= merge(irq_enable_q, write_data_q, write_mask_q) & IRQ_DEFINED;
        end
        REG_BUCKET: begin
          bucket_q <= merge(bucket_q, write_data_q, write_mask_q) & BUCKET_WRITABLE;
        end
        REG_INIT_TIMEOUT: begin
          init_timeout_q <= TIMEOUT_W'(merge(DATA_W'(init_timeout_q), write_data_q, write_mask_q));
        end
        REG_SLOT_CTRL: begin
          slot_external_q <= write_mask_q[0] ? write_data_q[0] : slot_external_q;
        end
        REG_SLOT_PERIOD: begin
          slot_period_q <= PERIOD_W'(merge(DATA_W'(slot_period_q), write_data_q, write_mask_q));
        end
        default: begin
        end
      endcase
    end
  end

  // LANE CONTROL
  logic           [NL-1:0] lane_start_q;
  logic           [NL-1:0] auto_start_q;
  // verilator lint_off UNUSEDSIGNAL
  lane_ctrl_reg_t          lane_ctrl_written;  // reserved bits are dropped
  // verilator lint_on UNUSEDSIGNAL

  assign lane_ctrl_written = write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_start_q <= {NL{LANE_CTRL_RESET.lane_start}};
      auto_start_q <= {NL{LANE_CTRL_RESET.auto_start}};
    end else if (write_lane_ctrl && write_mask_q[0]) begin
      lane_start_q[target_q.lane_sel] <= lane_ctrl_written.lane_start;
      auto_start_q[target_q.lane_sel] <= lane_ctrl_written.auto_start;
    end
  end

  // QOS
  qos_ctrl_reg_t [NV-1:0]             qos_ctrl_q;
  bw_limit_reg_t [NV-1:0]             bw_limit_q;
  logic          [NV-1:0][TIME_W-1:0] under_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NV; v++) begin
        qos_ctrl_q[v]   <= (v == 0) ? QOS_CTRL_VC0_RESET : QOS_CTRL_RESET;
        bw_limit_q[v]   <= BW_LIMIT_RESET;
        under_time_q[v] <= UNDER_TIME_RESET;
      end
    end else if (write_qos) begin
      unique case (target_q.qos_reg)
        QOS_CTRL: begin
          qos_ctrl_q[target_q.vc_sel] <=
              merge(qos_ctrl_q[target_q.vc_sel], write_data_q, write_mask_q) & QOS_CTRL_WRITABLE;
        end
        QOS_BW_LIMIT: begin
          bw_limit_q[target_q.vc_sel] <=
              merge(bw_limit_q[target_q.vc_sel], write_data_q, write_mask_q);
        end
        QOS_UNDER_TIME: begin
          under_time_q[target_q.vc_sel] <=
              TIME_W'(merge(DATA_W'(under_time_q[target_q.vc_sel]), write_data_q, write_mask_q));
        end
        default: begin
        end
      endcase
    end
  end

  // SLOT TABLE
  // The table sits in sdl_mac. The field of an entry lies in byte 0, so a write without
  // that strobe leaves the entry alone and is not passed on.
  sdl_slot_wr_t slot_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_q <= '0;
    end else begin
      slot_wr_q.valid <= 1'b0;
      if (write_slot && write_mask_q[0]) begin
        slot_wr_q.valid <= 1'b1;
        slot_wr_q.index <= target_q.slot_index;
        slot_wr_q.mask  <= MAX_VCS'(write_data_q[NV-1:0]);
      end
    end
  end

  assign slot_wr = slot_wr_q;

  // Reads go to the registered read port of the table, which answers in the access phase.
  assign slot_read = setup && !apb_req.pwrite && decode.hit_slot;
  assign slot_read_index = decode.slot_index;

  // CONTROL OUTPUTS
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      lane_ctrl[l].lane_start   = lane_start_q[l];
      lane_ctrl[l].auto_start   = auto_start_q[l];
      lane_ctrl[l].bucket_inc   = bucket_q.inc;
      lane_ctrl[l].bucket_leak  = bucket_q.leak;
      lane_ctrl[l].bucket_limit = bucket_q.limit;
      lane_ctrl[l].init_timeout = init_timeout_q;
    end
  end

  always_comb begin
    mac_ctrl = '0;
    for (int v = 0; v < NV; v++) begin
      mac_ctrl.priority_level[v] = qos_ctrl_q[v].priority_level;
      mac_ctrl.reservation[v]    = qos_ctrl_q[v].reservation;
      mac_ctrl.bw_max[v]         = bw_limit_q[v].bw_max;
      mac_ctrl.bw_min[v]         = bw_limit_q[v].bw_min;
      mac_ctrl.under_time[v]     = under_time_q[v];
    end
    mac_ctrl.slot_external = slot_external_q;
    mac_ctrl.slot_period   = slot_period_q;
  end

  // COUNTERS AND INTERRUPT STATUS
  logic     [           NL-1:0][LANE_COUNTERS-1:0]              lane_clear;
  logic     [           NL-1:0][LANE_COUNTERS-1:0][COUNT_W-1:0] lane_count;
  logic     [LINK_COUNTERS-1:0]                                 link_clear;
  logic     [LINK_COUNTERS-1:0][      COUNT_W-1:0]              link_count;
  logic     [           NV-1:0]                                 violation_clear;
  logic     [           NV-1:0][      COUNT_W-1:0]              violation_count;
  irq_reg_t                                                     irq_clear;
  irq_reg_t                                                     irq_status;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int c = 0; c < LANE_COUNTERS; c++) begin
        lane_clear[l][c] = write && target_q.hit_lane && 32'(target_q.lane_index) == l
                        && 32'(target_q.lane_reg) == 32'(LANE_CODE_ERR) + c;
      end
    end
    for (int c = 0; c < LINK_COUNTERS; c++) begin
      link_clear[c] = write && target_q.hit_link_counter && 32'(target_q.link_index) == c;
    end
    for (int v = 0; v < NV; v++) begin
      violation_clear[v] = write && target_q.hit_violation && 32'(target_q.link_index) == v;
    end
    irq_clear = '0;
    if (write_global && target_q.global_reg == REG_IRQ_STATUS) begin
      irq_clear = write_data_q & write_mask_q;
    end
  end

  sdl_mgmt_events #(
      .CFG(CFG)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_stat      (lane_stat),
      .link_stat      (link_stat),
      .mac_stat       (mac_stat),
      .rtx_ev         (rtx_ev),
      .rrx_ev         (rrx_ev),
      .vcb_ev         (vcb_ev),
      .lane_clear     (lane_clear),
      .link_clear     (link_clear),
      .violation_clear(violation_clear),
      .irq_clear      (irq_clear),
      .lane_count     (lane_count),
      .link_count     (link_count),
      .violation_count(violation_count),
      .irq_status     (irq_status)
  );

  // INTERRUPT
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // READ MUX
  logic [DATA_W-1:0] read_data;

  always_comb begin
    config_reg_t      config_value;
    link_status_reg_t link_status_value;
    lane_status_reg_t lane_status_value;
    lane_ctrl_reg_t   lane_ctrl_value;

    config_value                    = '0;
    config_value.lanes              = 4'(NL);
    config_value.dp_words           = 4'(CFG.dp_words);
    config_value.vcs                = 4'(NV);

    link_status_value               = '0;
    link_status_value.link_up       = link_stat.link_up;
    link_status_value.dll_fresh     = link_stat.dll_fresh;
    link_status_value.tx_mask       = link_stat.tx_mask;
    link_status_value.rx_mask       = link_stat.rx_mask;

    lane_ctrl_value                 = '0;
    lane_ctrl_value.lane_start      = lane_start_q[decode.lane_sel];
    lane_ctrl_value.auto_start      = auto_start_q[decode.lane_sel];

    lane_status_value               = '0;
    lane_status_value.state         = lane_stat[decode.lane_sel].state;
    lane_status_value.rx_inverted   = lane_stat[decode.lane_sel].rx_inverted;
    lane_status_value.far_active    = lane_stat[decode.lane_sel].far_active;
    lane_status_value.far_dll_fresh = lane_stat[decode.lane_sel].far_dll_fresh;
    lane_status_value.bucket        = lane_stat[decode.lane_sel].bucket;

    read_data                       = '0;
    unique case (decode.block)
      BLOCK_GLOBAL: begin
        unique case (decode.global_reg)
          REG_CONFIG: read_data = config_value;
          REG_IRQ_STATUS: read_data = irq_status;
          REG_IRQ_ENABLE: read_data = irq_enable_q;
          REG_LINK_STATUS: read_data = link_status_value;
          REG_BUCKET: read_data = bucket_q;
          REG_INIT_TIMEOUT: read_data = DATA_W'(init_timeout_q);
          REG_SLOT_CTRL: read_data = DATA_W'(slot_external_q);
          REG_SLOT_PERIOD: read_data = DATA_W'(slot_period_q);
          REG_SLOT_STATUS: read_data = DATA_W'(mac_stat.slot);
          default: read_data = '0;
        endcase
      end
      BLOCK_LANE: begin
        unique case (decode.lane_reg)
          LANE_CTRL: read_data = lane_ctrl_value;
          LANE_STATUS: read_data = lane_status_value;
          default: read_data = lane_count[decode.lane_sel][decode.lane_reg-LANE_CODE_ERR];
        endcase
      end
      BLOCK_LINK: begin
        if (decode.link_upper) begin
          read_data = violation_count[decode.violation_sel];
        end else begin
          read_data = link_count[decode.link_index];
        end
      end
      BLOCK_QOS: begin
        unique case (decode.qos_reg)
          QOS_CTRL: read_data = qos_ctrl_q[decode.vc_sel];
          QOS_BW_LIMIT: read_data = bw_limit_q[decode.vc_sel];
          QOS_UNDER_TIME: read_data = DATA_W'(under_time_q[decode.vc_sel]);
          QOS_CREDIT: read_data = DATA_W'(credit[decode.vc_sel]);
        endcase
      end
      BLOCK_SLOT: begin
        read_data = '0;  // from the read port of the table
      end
      default: begin
        read_data = '0;
      end
    endcase

    // Unmapped addresses read as zero.
    if (!hit) begin
      read_data = '0;
    end
  end

  // APB RESPONSE
  // The read data register holds a value only in the access phase of a read and is zero
  // in every other cycle, so that an interconnect can OR the read data of its slaves.
  logic [DATA_W-1:0] prdata_q;
  logic              pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      prdata_q <= (setup && !apb_req.pwrite) ? read_data : '0;
      if (setup) begin
        pslverr_q <= !hit;
      end
    end
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = pready_q;
    apb_rsp.prdata  = prdata_q | DATA_W'(slot_read_mask[NV-1:0]);
    apb_rsp.pslverr = pslverr_q && apb_req.psel && apb_req.penable;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_stable_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel && apb_req.penable |-> $past(
      apb_req.psel
  ) && $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ))
  else $error("sdl_mgmt: APB access phase without a matching setup phase");

  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && !apb_req.penable |=> apb_req.psel && apb_req.penable)
  else $error("sdl_mgmt: APB setup phase not followed by an access phase");

  a_slot_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) slot_wr.valid |-> $past(write_slot))
  else $error("sdl_mgmt: slot write without an APB write");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable_q)))
  else $error("sdl_mgmt: irq does not follow the enabled status");

  a_config_fits :
  assert property (@(posedge clk) NL <= MAX_LANES && NV <= MAX_VCS)
  else $error("sdl_mgmt: build larger than the register map");
`endif
`endif

endmodule
