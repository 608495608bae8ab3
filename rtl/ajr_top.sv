// Aljanah-RX receiver back end, top level
module ajr_top #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    parameter type lane_status_t = ajr_pkg::ajr_lane_status_t,
    parameter type remap_req_t = ajr_pkg::ajr_remap_req_t,
    parameter type remap_rsp_t = ajr_pkg::ajr_remap_rsp_t,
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
    output lane_status_t [NUM_PHYS-1:0] lm_status,
    output logic                        lm_req_valid,
    input  logic                        lm_req_ready,
    output remap_req_t                  lm_req,
    input  logic                        lm_rsp_valid,
    output logic                        lm_rsp_ready,
    input  remap_rsp_t                  lm_rsp
);

  // Units not yet built hold their outputs idle
  assign pi_code = '0;
  assign ref_pi_code = '0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tuser = '1;
  assign pready = 1'b0;
  assign prdata = '0;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign lm_status = '0;
  assign lm_req_valid = 1'b0;
  assign lm_req = '0;
  assign lm_rsp_ready = 1'b0;

endmodule
