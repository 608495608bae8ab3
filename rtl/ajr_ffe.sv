// Feed-forward equalizer: P parallel outputs of a NUM_TAPS-tap FIR.
// The first stage forms every tap product with the taps of the bank that is
// active when the beat enters, and records that bank's tag with the beat. The
// second stage sums the products, rounds, and saturates to EQ_W. Output k of a
// beat is symbol k - NUM_PRE of that beat, so the last NUM_TAPS - 1 samples of
// the previous valid beat are kept instead of waiting for the next one.
module ajr_ffe #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    // Assertions read rst_n in disable iff, which lint reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic soft_reset,

    input logic                                              in_valid,
    input logic               [CFG.P-1:0][ajr_pkg::FE_W-1:0] in_data,
    input logic                                              active_sel,
    input ajr_pkg::ajr_bank_t [      1:0]                    banks,

    output logic                                out_valid,
    output logic [CFG.P-1:0][ajr_pkg::EQ_W-1:0] out_data,
    output logic                                out_tag
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;
  localparam int unsigned NUM_TAPS = CFG.NUM_TAPS;
  localparam int unsigned NUM_PRE = CFG.NUM_PRE;
  localparam int unsigned HIST = NUM_TAPS - 1;
  localparam int unsigned WINDOW = P + HIST;
  localparam int unsigned PROD_W = FE_W + TAP_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(NUM_TAPS) + 1;

  // Sample window, history first
  logic [  HIST-1:0][FE_W-1:0] history;
  logic [WINDOW-1:0][FE_W-1:0] window;

  assign window = {in_data, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (soft_reset) begin
      history <= '0;
    end else if (in_valid) begin
      history <= in_data[P-1-:HIST];
    end
  end

  // Product stage
  logic [P-1:0][NUM_TAPS-1:0][PROD_W-1:0] products;
  logic product_valid;
  logic product_tag;

  for (genvar k = 0; k < P; k++) begin : g_product
    for (genvar j = 0; j < NUM_TAPS; j++) begin : g_tap
      logic signed [FE_W-1:0] sample;

      assign sample = $signed(window[k+HIST-j]);

      if (j == NUM_PRE) begin : g_main
        always_ff @(posedge clk) begin
          products[k][j] <= PROD_W'(sample) <<< TAP_FRAC;
        end
      end else begin : g_multiply
        always_ff @(posedge clk) begin
          products[k][j] <= PROD_W'(sample) * PROD_W'($signed(banks[active_sel].taps[j]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_tag   <= 1'b0;
    end else if (soft_reset) begin
      product_valid <= 1'b0;
      product_tag   <= active_sel;
    end else begin
      product_valid <= in_valid;
      product_tag   <= active_sel;
    end
  end

  // Sum stage
  for (genvar k = 0; k < P; k++) begin : g_sum
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-TAP_FRAC-1:0] rounded;

    always_comb begin
      sum = SUM_W'(1 << (TAP_FRAC - 1));
      for (int j = 0; j < NUM_TAPS; j++) begin
        sum = sum + SUM_W'($signed(products[k][j]));
      end
    end

    assign rounded = (SUM_W - TAP_FRAC)'(sum >>> TAP_FRAC);

    always_ff @(posedge clk) begin
      if (rounded > $signed((SUM_W - TAP_FRAC)'(2 ** (EQ_W - 1) - 1))) begin
        out_data[k] <= {1'b0, {(EQ_W - 1) {1'b1}}};
      end else if (rounded < -$signed((SUM_W - TAP_FRAC)'(2 ** (EQ_W - 1)))) begin
        out_data[k] <= {1'b1, {(EQ_W - 1) {1'b0}}};
      end else begin
        out_data[k] <= rounded[EQ_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= 1'b0;
    end else if (soft_reset) begin
      out_valid <= 1'b0;
      out_tag   <= product_tag;
    end else begin
      out_valid <= product_valid;
      out_tag   <= product_tag;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_TAPS <= MAX_TAPS && NUM_PRE < NUM_TAPS)
    else $error("tap count out of range");
  end

  property p_tag_travels;
    @(posedge clk) disable iff (!rst_n)
    in_valid && !soft_reset ##1 !soft_reset |=> out_valid && out_tag == $past(
        active_sel, 2
    );
  endproperty
  a_tag_travels :
  assert property (p_tag_travels);

  property p_valid_has_source;
    @(posedge clk) disable iff (!rst_n) out_valid |-> $past(
        in_valid, 2
    );
  endproperty
  a_valid_has_source :
  assert property (p_valid_has_source);

  property p_product_tag;
    @(posedge clk) disable iff (!rst_n) product_valid |-> product_tag == $past(
        active_sel
    );
  endproperty
  a_product_tag :
  assert property (p_product_tag);

  property p_soft_reset_clears;
    @(posedge clk) disable iff (!rst_n) soft_reset |=> !product_valid ##1 !out_valid;
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears);
`endif

endmodule
