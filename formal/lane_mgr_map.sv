// Active map of the lane manager under any commits, repairs and responses
module lane_mgr_map #(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_in,

    input logic [7:0][ajr_pkg::PHYS_W-1:0] map_shadow,
    input logic [3:0] lanes_shadow,
    input logic commit,
    input logic repair_en,
    input logic [15:0] repair_timeout,
    input logic [15:0] repair_holdoff,
    input logic repair_release,
    input ajr_pkg::ajr_lane_status_t [NUM_LANES:0] lane_status,
    input logic [NUM_LANES:0] lane_reset,
    input logic lm_req_ready,
    input logic lm_rsp_valid,
    input ajr_pkg::ajr_remap_rsp_t lm_rsp
);

  import ajr_pkg::*;

  localparam ajr_cfg_t CFG = ajr_cfg_small(NUM_LANES, 32, 8);
  localparam int unsigned NUM_PHYS = NUM_LANES + 1;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  logic [7:0][PHYS_W-1:0] map_active;
  logic [3:0] lanes_active;
  logic commit_pending;
  ajr_commit_result_e commit_result;
  logic [NUM_PHYS-1:0] mapped;
  logic [NUM_PHYS-1:0] group_lanes;
  logic repair_outstanding;
  logic repair_pending;
  ajr_remap_req_t repair_req;
  logic [NUM_PHYS-1:0] reserved;
  logic [NUM_PHYS-1:0] held;
  logic [NUM_PHYS-1:0] hold_failed;
  logic [NUM_PHYS-1:0] hunt_restart;
  logic [NUM_PHYS-1:0][LANE_ID_W-1:0] hunt_id;
  logic [NUM_PHYS-1:0] hunt_id_valid;
  logic [NUM_PHYS-1:0] repair_event;
  logic [CNT_W-1:0] rsp_dropped_count;
  logic [NUM_IRQ-1:0] irq_event;
  ajr_lane_status_t [NUM_PHYS-1:0] lm_status;
  logic lm_req_valid;
  ajr_remap_req_t lm_req;
  logic lm_rsp_ready;

  ajr_lane_mgr #(
      .CFG(CFG)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .map_shadow        (map_shadow),
      .lanes_shadow      (lanes_shadow),
      .commit            (commit),
      .repair_en         (repair_en),
      .repair_timeout    (repair_timeout),
      .repair_holdoff    (repair_holdoff),
      .repair_release    (repair_release),
      .lane_status       (lane_status),
      .lane_reset        (lane_reset),
      .map_active        (map_active),
      .lanes_active      (lanes_active),
      .commit_pending    (commit_pending),
      .commit_result     (commit_result),
      .mapped            (mapped),
      .group_lanes       (group_lanes),
      .repair_outstanding(repair_outstanding),
      .repair_pending    (repair_pending),
      .repair_req        (repair_req),
      .reserved          (reserved),
      .held              (held),
      .hold_failed       (hold_failed),
      .hunt_restart      (hunt_restart),
      .hunt_restart_next (),
      .hunt_id           (hunt_id),
      .hunt_id_valid     (hunt_id_valid),
      .repair_event      (repair_event),
      .rsp_dropped_count (rsp_dropped_count),
      .irq_event         (irq_event),
      .lm_status         (lm_status),
      .lm_req_valid      (lm_req_valid),
      .lm_req_ready      (lm_req_ready),
      .lm_req            (lm_req),
      .lm_rsp_valid      (lm_rsp_valid),
      .lm_rsp_ready      (lm_rsp_ready),
      .lm_rsp            (lm_rsp)
  );

  // Every used entry names a real lane, no two entries name the same one,
  // and entries past the build's lanes are unused
  logic one_to_one;

  always_comb begin
    one_to_one = 1'b1;
    for (int l = 0; l < 8; l++) begin
      if (l >= NUM_LANES && map_active[l] != PHYS_NONE) begin
        one_to_one = 1'b0;
      end
      if (map_active[l] != PHYS_NONE && 32'(map_active[l]) >= NUM_PHYS) begin
        one_to_one = 1'b0;
      end
      for (int m = l + 1; m < 8; m++) begin
        if (map_active[l] != PHYS_NONE && map_active[l] == map_active[m]) begin
          one_to_one = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      map_one_to_one : assert (one_to_one);
      lane_count_in_range : assert (lanes_active != '0 && 32'(lanes_active) <= NUM_LANES);
    end
  end

endmodule
