// Register map of the management block: offsets, link counter order and field layouts.
package sdl_mgmt_pkg;

  import sdl_pkg::*;

  localparam int unsigned MGMT_DATA_W = 32;
  localparam int unsigned MGMT_ADDR_W = 12;
  localparam int unsigned COUNT_W = 32;

  // ADDRESS MAP
  localparam logic [3:0] BLOCK_GLOBAL = 4'h0;
  localparam logic [3:0] BLOCK_LANE = 4'h1;
  localparam logic [3:0] BLOCK_LINK = 4'h2;
  localparam logic [3:0] BLOCK_QOS = 4'h3;
  localparam logic [3:0] BLOCK_SLOT = 4'h4;

  localparam logic [5:0] REG_CONFIG = 6'h00;
  localparam logic [5:0] REG_IRQ_STATUS = 6'h01;
  localparam logic [5:0] REG_IRQ_ENABLE = 6'h02;
  localparam logic [5:0] REG_LINK_STATUS = 6'h03;
  localparam logic [5:0] REG_BUCKET = 6'h04;
  localparam logic [5:0] REG_INIT_TIMEOUT = 6'h05;
  localparam logic [5:0] REG_SLOT_CTRL = 6'h06;
  localparam logic [5:0] REG_SLOT_PERIOD = 6'h07;
  localparam logic [5:0] REG_SLOT_STATUS = 6'h08;

  localparam logic [2:0] LANE_CTRL = 3'h0;
  localparam logic [2:0] LANE_STATUS = 3'h1;
  localparam logic [2:0] LANE_CODE_ERR = 3'h2;
  localparam logic [2:0] LANE_LOS = 3'h5;
  localparam int unsigned LANE_COUNTERS = 4;  // code, disparity, bucket overflow, LOS

  localparam logic [1:0] QOS_CTRL = 2'h0;
  localparam logic [1:0] QOS_BW_LIMIT = 2'h1;
  localparam logic [1:0] QOS_UNDER_TIME = 2'h2;
  localparam logic [1:0] QOS_CREDIT = 2'h3;

  // link counters, in address order from the start of the link block
  typedef enum int unsigned {
    CNT_CRC_ERR,
    CNT_SEQ_ERR,
    CNT_FRAME_ERR,
    CNT_CODE_ERR,
    CNT_STRIPE_ERR,
    CNT_ALIGN_ERR,
    CNT_NACK_TX,
    CNT_NACK_RX,
    CNT_RETRY_TX,
    CNT_RETRY_RX,
    CNT_FRAMES_RESENT,
    CNT_FULL_TX,
    CNT_FULL_RX,
    CNT_PEER_RESET,
    CNT_FRAMES_LOST,
    CNT_BC_LOST,
    CNT_FRAMES_OK,
    LINK_COUNTERS
  } link_counter_e;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [19:0] reserved;
    logic [3:0]  vcs;
    logic [3:0]  dp_words;
    logic [3:0]  lanes;
  } config_reg_t;

  typedef struct packed {
    logic [7:0] underuse;
    logic [7:0] overuse;
    logic [8:0] reserved;
    logic       frames_lost;
    logic       credit_violation;
    logic       lane_fault;
    logic       retry;
    logic       peer_reset;
    logic       link_down;
    logic       link_up;
  } irq_reg_t;

  typedef struct packed {
    logic [15:0]          reserved;
    logic [MAX_LANES-1:0] rx_mask;
    logic [MAX_LANES-1:0] tx_mask;
    logic [5:0]           reserved_low;
    logic                 dll_fresh;
    logic                 link_up;
  } link_status_reg_t;

  typedef struct packed {
    logic [3:0]  reserved;
    logic [11:0] leak;
    logic [7:0]  limit;
    logic [3:0]  reserved_low;
    logic [3:0]  inc;
  } bucket_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        auto_start;
    logic        lane_start;
  } lane_ctrl_reg_t;

  typedef struct packed {
    logic [15:0]     reserved;
    logic [7:0]      bucket;
    logic            reserved_low;
    logic            far_dll_fresh;
    logic            far_active;
    logic            rx_inverted;
    sdl_lane_state_e state;
  } lane_status_reg_t;

  typedef struct packed {
    logic [15:0]       reserved;
    logic [7:0]        reservation;
    logic [4:0]        reserved_low;
    logic [PRIO_W-1:0] priority_level;
  } qos_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] bw_min;
    logic [15:0] bw_max;
  } bw_limit_reg_t;

  // interrupt status bits that exist in a build with this many VCs
  function automatic irq_reg_t irq_defined(input int unsigned vcs);
    irq_reg_t defined;
    defined = '1;
    defined.reserved = '0;
    defined.overuse = 8'((1 << vcs) - 1);
    defined.underuse = 8'((1 << vcs) - 1);
    return defined;
  endfunction

endpackage
