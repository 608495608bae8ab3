// Small build: 8 + 1 lanes, P = 32, 8 taps
module ajr_top_p32_l8 #(
    localparam ajr_pkg::ajr_cfg_t CFG = ajr_pkg::ajr_cfg_small(8, 32, 8),
    localparam int unsigned NUM_PHYS = ajr_pkg::ajr_num_phys(CFG),
    localparam int unsigned TDATA_W = CFG.NUM_LANES * CFG.P * ajr_pkg::SYM_W
) (
    input logic clk,
    input logic rst_n,

    // ADC and phase interpolators
    input  logic [     NUM_PHYS-1:0]                                        adc_valid,
    input  logic [     NUM_PHYS-1:0][        CFG.P-1:0][ajr_pkg::ADC_W-1:0] adc_data,
    output logic [     NUM_PHYS-1:0][ajr_pkg::PI_W-1:0]                     pi_code,
    output logic [ajr_pkg::PI_W-1:0]                                        ref_pi_code,

    // Bonded output
    output logic                     m_axis_tvalid,
    output logic [      TDATA_W-1:0] m_axis_tdata,
    output logic [CFG.NUM_LANES-1:0] m_axis_tuser,

    // APB4
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [  ajr_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [  ajr_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [ajr_pkg::APB_DATA_W/8-1:0] pstrb,
    input  logic [                      2:0] pprot,
    output logic                             pready,
    output logic [  ajr_pkg::APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output logic                             irq,

    // Link manager
    output ajr_pkg::ajr_lane_status_t [NUM_PHYS-1:0] lm_status,
    output logic                                     lm_req_valid,
    input  logic                                     lm_req_ready,
    output ajr_pkg::ajr_remap_req_t                  lm_req,
    input  logic                                     lm_rsp_valid,
    output logic                                     lm_rsp_ready,
    input  ajr_pkg::ajr_remap_rsp_t                  lm_rsp
);

  ajr_top #(
      .CFG(CFG)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .pi_code      (pi_code),
      .ref_pi_code  (ref_pi_code),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq),
      .lm_status    (lm_status),
      .lm_req_valid (lm_req_valid),
      .lm_req_ready (lm_req_ready),
      .lm_req       (lm_req),
      .lm_rsp_valid (lm_rsp_valid),
      .lm_rsp_ready (lm_rsp_ready),
      .lm_rsp       (lm_rsp)
  );

endmodule
