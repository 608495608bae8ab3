// Deskew buffer and alignment state of one physical lane.
// Beats go into a single-port RAM two to a word: the even beat waits in the
// beat holding register and the pair is written with the odd beat, while
// reads take the even cycles. The RAM word is only there in the cycle after
// its read, so the beats still wanted later go to the read holding register
// and, for an odd delay, back into the beat holding register, which the write
// side has just emptied. A lane joins when it writes a good marker while the
// group is up, and stays aligned as long as every group marker read finds
// its marker. A marker whose count was received must carry the expected
// count, and a damaged one at the lane's locked position is let through only
// when the lane's marker at the read before was good.
module ajr_deskew_lane #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT,
    localparam int unsigned DELAY_W = $clog2(CFG.DESKEW_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Common timing, with the low bits of the write count
    input logic [         DELAY_W:0] write_count,
    input logic                      group_up,
    input logic                      take_down,
    input logic                      form,
    input logic [       DELAY_W-1:0] join_delay,
    input logic                      join_in_range,
    input logic                      marker_check,
    input logic [ajr_pkg::SEQ_W-1:0] expected_seq,

    // Write side
    input logic                                          wr_valid,
    input logic [         CFG.P-1:0][ajr_pkg::SYM_W-1:0] wr_data,
    input logic                                          wr_marker,
    input logic                                          wr_marker_good,
    input logic [ajr_pkg::SEQ_W-1:0]                     wr_seq,
    input logic                                          wr_good,
    input logic                                          lane_reset,

    // Read side
    output logic [         CFG.P-1:0][ajr_pkg::SYM_W-1:0] rd_data,
    output logic                                          rd_marker,
    output logic [ajr_pkg::SEQ_W-1:0]                     rd_seq,
    output logic                                          rd_good,

    // State and events
    output logic               marker_ready,
    output logic               aligned,
    output logic               pending,
    output logic               skew_error,
    output logic [DELAY_W-1:0] delay,
    output logic               align_drop,
    output logic               skew_event
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;
  localparam int unsigned BEAT_W = P * SYM_W;
  localparam int unsigned ENTRY_W = BEAT_W + 3 + SEQ_W;
  localparam int unsigned WORD_W = 2 * ENTRY_W;
  localparam int unsigned WORDS = CFG.DESKEW_DEPTH / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);

  // The read pipeline adds two beats to every lane's delay: the address
  // register ahead of the RAM and the output register behind it.
  localparam logic [DELAY_W-1:0] READ_AHEAD = DELAY_W'(2);

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              marker;
    logic              marker_good;
    logic              good;
    logic [SEQ_W-1:0]  seq;
  } entry_t;

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_PENDING = 2'd1,
    ST_ALIGNED = 2'd2
  } state_e;

  state_e state;

  entry_t write_entry;
  entry_t beat_hold;
  logic write_slot;
  logic ram_en;
  logic ram_we;
  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [WORD_ADDR_W-1:0] read_word;
  // The beat within the word is picked by the parity select, so bit 0 of
  // the beat address goes unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DELAY_W-1:0] read_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  entry_t read_low;
  entry_t read_high;
  entry_t read_hold;
  entry_t read_entry;
  logic reading;
  logic read_fresh;
  logic low_held;
  logic high_held;
  logic entry_fresh;

  logic rd_marker_good;
  logic last_marker_good;
  logic join_ready;
  logic join_now;
  logic skew_miss;
  logic marker_ok;

  // Write side
  // A good marker written in this beat, before the lane's good state
  assign marker_ready = wr_valid && wr_marker && wr_marker_good && !lane_reset;

  always_comb begin
    write_entry.data = wr_data;
    write_entry.marker = wr_valid && wr_marker && !lane_reset;
    write_entry.marker_good = wr_valid && wr_marker && wr_marker_good && !lane_reset;
    write_entry.good = wr_valid && wr_good && !lane_reset;
    write_entry.seq = wr_seq;
  end

  assign write_slot = write_count[0];

  // RAM port, writes in odd beats and reads in even ones
  assign reading = (state != ST_IDLE) && !write_slot;
  assign ram_we = write_slot;
  assign ram_en = write_slot || reading;
  assign ram_addr = write_slot ? write_count[DELAY_W-1:1] : read_word;
  assign ram_wdata = {write_entry, beat_hold};

  ajr_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Read address, one beat ahead of the read
  assign read_beat = write_count[DELAY_W-1:0] + READ_AHEAD - delay;

  always_ff @(posedge clk) begin
    read_word <= read_beat[DELAY_W-1:1];
  end

  assign read_low  = ram_rdata[ENTRY_W-1:0];
  assign read_high = ram_rdata[WORD_W-1:ENTRY_W];

  // Holding registers. In an even cycle the beat holding register takes the
  // even beat for the next write. In an odd cycle the RAM word just read is
  // on rdata, and the beats of it that are wanted later are kept: the upper
  // beat for either delay parity, and the lower beat for an odd delay.
  always_ff @(posedge clk) begin
    if (!write_slot) begin
      beat_hold <= write_entry;
    end else begin
      beat_hold <= read_low;
      read_hold <= read_high;
    end
  end

  // Whether each holding register carries a word that was really read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fresh <= 1'b0;
      low_held   <= 1'b0;
      high_held  <= 1'b0;
    end else begin
      read_fresh <= reading;
      if (write_slot) begin
        low_held  <= read_fresh;
        high_held <= read_fresh;
      end else begin
        low_held <= 1'b0;
      end
    end
  end

  // Beat for the output register, chosen by delay and beat parity. The RAM
  // output is taken only in the odd cycle right after a read.
  always_comb begin
    if (write_slot) begin
      read_entry  = delay[0] ? read_hold : read_low;
      entry_fresh = delay[0] ? high_held : read_fresh;
    end else begin
      read_entry  = delay[0] ? beat_hold : read_hold;
      entry_fresh = delay[0] ? low_held : high_held;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_marker <= 1'b0;
      rd_marker_good <= 1'b0;
      rd_good <= 1'b0;
    end else begin
      rd_marker <= (state != ST_IDLE) && entry_fresh && read_entry.marker;
      rd_marker_good <= (state != ST_IDLE) && entry_fresh && read_entry.marker_good;
      rd_good <= (state != ST_IDLE) && entry_fresh && read_entry.good;
    end
  end

  always_ff @(posedge clk) begin
    rd_data <= read_entry.data;
    rd_seq  <= read_entry.seq;
  end

  // Joining and the group marker check. The lane's good state and the
  // group's form signal arrive late in the beat, so each passes one gate
  // (join_now) on its way to the state. While the group is down every lane
  // is idle and only the founders' marker write can move it.
  assign join_ready = marker_ready && (!group_up || (!take_down && (state == ST_IDLE) && join_in_range));
  assign join_now = wr_good && join_ready && (group_up || form);
  assign skew_miss = wr_good && marker_ready && group_up && !take_down && (state == ST_IDLE) &&
      !join_in_range;
  assign marker_ok = rd_marker && (rd_marker_good ? (rd_seq == expected_seq) :
      ((state == ST_ALIGNED) && last_marker_good));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay <= '0;
    end else if (join_now) begin
      delay <= join_delay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      last_marker_good <= 1'b0;
      skew_error <= 1'b0;
      align_drop <= 1'b0;
      skew_event <= 1'b0;
    end else begin
      align_drop <= 1'b0;
      skew_event <= skew_miss;
      if (!group_up) begin
        state <= join_now ? ST_PENDING : ST_IDLE;
        skew_error <= 1'b0;
      end else if (take_down) begin
        state <= ST_IDLE;
        skew_error <= 1'b0;
      end else if (lane_reset) begin
        state <= ST_IDLE;
        skew_error <= 1'b0;
        align_drop <= marker_check && (state != ST_IDLE);
      end else if (marker_check && (state != ST_IDLE)) begin
        last_marker_good <= rd_marker_good;
        if (marker_ok) begin
          state <= ST_ALIGNED;
        end else begin
          state <= ST_IDLE;
          align_drop <= 1'b1;
        end
      end else if (join_now) begin
        state <= ST_PENDING;
        skew_error <= 1'b0;
      end else if (skew_miss) begin
        skew_error <= 1'b1;
      end
    end
  end

  assign aligned = (state == ST_ALIGNED);
  assign pending = (state == ST_PENDING);

`ifndef SYNTHESIS
  // Reference copy of the last two buffer depths of writes: an aligned lane
  // reads exactly the beat written Dp + 2 cycles before, so words leave in
  // order with none lost or repeated
  localparam int unsigned HISTORY_W = DELAY_W + 1;

  entry_t written[2*CFG.DESKEW_DEPTH];
  // The sequence tag is checked by the group's marker read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HISTORY_W-1:0] expected_index;

  always_ff @(posedge clk) written[write_count[DELAY_W:0]] <= write_entry;

  assign expected_index = write_count[DELAY_W:0] - HISTORY_W'(delay) - HISTORY_W'(2);
  assign expected = written[expected_index];

  aligned_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned |-> rd_data == expected.data && rd_good == expected.good &&
      rd_marker == expected.marker && rd_marker_good == expected.marker_good);

  damaged_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (marker_check && (state != ST_IDLE) && group_up && !take_down && !lane_reset &&
       !rd_marker_good && !last_marker_good) |=> (state == ST_IDLE));

  // The RAM output is undefined except right after a read
  aligned_reads_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) aligned |-> $past(entry_fresh));

  checked_reads_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      (marker_check && (state != ST_IDLE)) |-> $past(
      entry_fresh
  ));

  port_never_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_we && reading));

  delay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state != ST_IDLE) |-> (delay >= DELAY_W'(CFG.DMIN)));

  delay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state != ST_IDLE) && group_up && !take_down && !lane_reset) |=> $stable(
      delay
  ));

  idle_without_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      !group_up |-> (state == ST_IDLE) && !skew_error);

  aligned_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state != ST_ALIGNED) ##1 (state == ST_ALIGNED) |-> $past(
      marker_check && marker_ok
  ));
`endif

endmodule
