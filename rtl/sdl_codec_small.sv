// Small build of the codec.
module sdl_codec_small
  import sdl_pkg::*;
#(
    localparam sdl_cfg_t CFG = SDL_CFG_SMALL,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned NV = CFG.num_vcs
) (
    input  logic                                clk,
    input  logic                                rst_n,
    output logic            [NL-1:0][PHY_W-1:0] tx_data,
    output logic            [NL-1:0]            tx_en,
    input  logic            [NL-1:0]            rx_clk,
    input  logic            [NL-1:0]            rx_rst_n,
    input  logic            [NL-1:0][PHY_W-1:0] rx_data,
    output logic            [NL-1:0]            rx_en,
    input  logic            [NL-1:0]            rx_los,
    input  sdl_axis32_req_t [NV-1:0]            s_axis_req,
    output sdl_axis_rsp_t   [NV-1:0]            s_axis_rsp,
    output sdl_axis32_req_t [NV-1:0]            m_axis_req,
    input  sdl_axis_rsp_t   [NV-1:0]            m_axis_rsp,
    input  sdl_bc_req_t                         s_bc_req,
    output sdl_bc_rsp_t                         s_bc_rsp,
    output sdl_bc_req_t                         m_bc_req,
    input  sdl_bc_rsp_t                         m_bc_rsp,
    input  sdl_apb_req_t                        apb_req,
    output sdl_apb_rsp_t                        apb_rsp,
    input  logic                                slot_tick,
    output logic                                irq
);

  sdl_codec #(
      .CFG       (CFG),
      .axis_req_t(sdl_axis32_req_t),
      .axis_rsp_t(sdl_axis_rsp_t),
      .apb_req_t (sdl_apb_req_t),
      .apb_rsp_t (sdl_apb_rsp_t),
      .bc_req_t  (sdl_bc_req_t),
      .bc_rsp_t  (sdl_bc_rsp_t)
  ) u_codec (
      .clk       (clk),
      .rst_n     (rst_n),
      .tx_data   (tx_data),
      .tx_en     (tx_en),
      .rx_clk    (rx_clk),
      .rx_rst_n  (rx_rst_n),
      .rx_data   (rx_data),
      .rx_en     (rx_en),
      .rx_los    (rx_los),
      .s_axis_req(s_axis_req),
      .s_axis_rsp(s_axis_rsp),
      .m_axis_req(m_axis_req),
      .m_axis_rsp(m_axis_rsp),
      .s_bc_req  (s_bc_req),
      .s_bc_rsp  (s_bc_rsp),
      .m_bc_req  (m_bc_req),
      .m_bc_rsp  (m_bc_rsp),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .slot_tick (slot_tick),
      .irq       (irq)
  );

endmodule
