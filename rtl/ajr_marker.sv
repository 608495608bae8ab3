// Marker lock and lane alignment of one physical lane.
// While hunting, the search checks every symbol offset of the last two beats
// and takes the first good marker as a candidate. From then on the aligner
// rotates the lane onto that offset, so the expected marker sits at symbols 0
// to 31 of one aligned beat and is checked there once per marker period. Two
// good markers one period apart lock the lane and four bad ones in a row drop
// it again. While locked, the search keeps watching every other position, and
// a marker found there is never let out as payload and drops the lock.
module ajr_marker #(
    parameter ajr_pkg::ajr_cfg_t CFG = ajr_pkg::AJR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                 in_valid,
    input logic [CFG.P-1:0][ajr_pkg::SYM_W-1:0] in_data,

    input logic                          force_unlock,
    input logic                          hunt_restart,
    input logic [ajr_pkg::LANE_ID_W-1:0] hunt_id,
    input logic                          hunt_id_valid,

    output logic                                              out_valid,
    output logic [             CFG.P-1:0][ajr_pkg::SYM_W-1:0] out_data,
    output logic                                              out_marker,
    output logic                                              out_marker_good,
    output logic [    ajr_pkg::SEQ_W-1:0]                     out_seq,
    output logic                                              locked,
    output logic                                              locked_next,
    output logic [ajr_pkg::LANE_ID_W-1:0]                     marker_id,

    output logic good_marker,
    output logic bad_marker,
    output logic crc_error,
    output logic lock_loss,
    output logic id_mismatch
);

  import ajr_pkg::*;

  localparam int unsigned P = CFG.P;
  localparam int unsigned SYMBOL_OFFSET_W = $clog2(P);
  localparam int unsigned COUNT_W = $clog2(CFG.MARKER_PERIOD);
  localparam int unsigned BAD_LIMIT = 4;
  localparam int unsigned BAD_W = $clog2(BAD_LIMIT);

  // A search hit reaches the state one cycle after the same marker would
  // have been at the aligned stage, so the count restarts at two.
  localparam logic [COUNT_W-1:0] COUNT_AFTER_HIT = COUNT_W'(2);

  typedef enum logic [1:0] {
    ST_HUNT    = 2'd0,
    ST_CONFIRM = 2'd1,
    ST_LOCKED  = 2'd2
  } state_e;

  state_e state;
  state_e state_next;

  logic previous_valid;
  logic [P-1:0][SYM_W-1:0] previous_data;
  logic window_valid;
  logic [2*P-1:0][SYM_W-1:0] window;

  logic [SYMBOL_OFFSET_W-1:0] offset;
  logic [COUNT_W-1:0] beat_count;
  logic [SEQ_W-1:0] expected_seq;
  logic [LANE_ID_W-1:0] lane_id;
  logic [BAD_W-1:0] bad_count;
  logic [SEQ_W-1:0] seq_now;

  logic [P-1:0] sync_found;
  logic [P-1:0] framed_found;
  logic [P-1:0] expected_here;
  logic marker_due;
  logic block_rest;
  logic marker_seen;
  logic sync_at_lock;
  logic stray_sync;
  logic stray_framed;
  logic [1:0] stray_after;
  logic stray_framed_q;
  logic stray_drop;
  logic stray_erase;

  logic hit_valid;
  logic [SYMBOL_OFFSET_W-1:0] hit_offset;
  logic [LANE_ID_W-1:0] hit_id;
  logic [SEQ_W-1:0] hit_seq;

  logic aligned_valid;
  logic [P-1:0][SYM_W-1:0] aligned;

  logic header_sync_ok;
  logic header_crc_ok;
  logic [LANE_ID_W-1:0] header_id;
  logic [SEQ_W-1:0] header_seq;

  logic at_marker;
  logic marker_framed;
  logic marker_good;
  logic marker_other_id;
  logic drop;
  logic take_hit;

  // Two-beat window, the older beat first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
    end else if (soft_reset) begin
      previous_valid <= 1'b0;
    end else begin
      previous_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    previous_data <= in_data;
  end

  assign window_valid = previous_valid && in_valid && !soft_reset;
  assign window = {in_data, previous_data};

  // Search
  ajr_marker_search #(
      .CFG(CFG)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (soft_reset),
      .window_valid (window_valid),
      .window       (window),
      .hunt_id      (hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .sync_found   (sync_found),
      .framed_found (framed_found),
      .hit_valid    (hit_valid),
      .hit_offset   (hit_offset),
      .hit_id       (hit_id),
      .hit_seq      (hit_seq)
  );

  // Aligner
  ajr_marker_align #(
      .CFG(CFG)
  ) u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (soft_reset),
      .window_valid (window_valid),
      .window       (window),
      .offset       (offset),
      .aligned_valid(aligned_valid),
      .aligned      (aligned)
  );

  // Check at the expected position
  ajr_marker_header u_header (
      .header (aligned[MARKER_HEADER_SYMBOLS-1:0]),
      .sync_ok(header_sync_ok),
      .crc_ok (header_crc_ok),
      .id     (header_id),
      .seq    (header_seq)
  );

  assign at_marker = (state != ST_HUNT) && (beat_count == '0);
  assign marker_framed = aligned_valid && header_sync_ok && header_crc_ok;
  assign marker_other_id = marker_framed && (header_id != lane_id);
  assign marker_good = marker_framed && (header_id == lane_id) && (header_seq == expected_seq) &&
      (!hunt_id_valid || (header_id == hunt_id));

  assign drop = soft_reset || force_unlock || hunt_restart;
  assign take_hit = (state == ST_HUNT) && hit_valid && !drop;

  // Markers away from the locked position. The window searched now reaches
  // the aligned stage next cycle, so the expected marker starts in it when
  // the count is about to wrap, and the rest of its block is in the window
  // after. The block seen from a shifted offset can itself pass the sync
  // check (a CRC of 0xF9 followed by the fill does), so while the expected
  // marker is there the rest of its block is not watched.
  assign marker_due = (beat_count == COUNT_W'(CFG.MARKER_PERIOD - 1));
  assign block_rest = (beat_count == '0);

  always_comb begin
    sync_at_lock = 1'b0;
    for (int o = 0; o < P; o++) begin
      if (SYMBOL_OFFSET_W'(o) == offset) begin
        sync_at_lock = sync_found[o];
      end
    end
  end

  always_comb begin
    for (int o = 0; o < P; o++) begin
      expected_here[o] = (marker_due && sync_at_lock && (SYMBOL_OFFSET_W'(o) >= offset)) ||
          (block_rest && marker_seen && (SYMBOL_OFFSET_W'(o) < offset));
    end
  end

  // Three aligned beats around the search hit cover every symbol of the
  // stray block, so none of them leaves as payload. A full header (sync
  // and CRC) also drops the lock, and the search hit of the same marker
  // then starts the new hunt.
  assign stray_sync   = (state == ST_LOCKED) && |(sync_found & ~expected_here);
  assign stray_framed = (state == ST_LOCKED) && |(framed_found & ~expected_here);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      stray_after <= '0;
      stray_framed_q <= 1'b0;
    end else if (soft_reset) begin
      marker_seen <= 1'b0;
      stray_after <= '0;
      stray_framed_q <= 1'b0;
    end else begin
      marker_seen <= marker_due && sync_at_lock;
      stray_after <= {stray_after[0], stray_sync};
      stray_framed_q <= stray_framed;
    end
  end

  assign stray_erase = stray_sync || (|stray_after);
  assign stray_drop  = stray_framed_q && (state == ST_LOCKED);

  // Lock state
  always_comb begin
    state_next = state;
    if (drop || stray_drop) begin
      state_next = ST_HUNT;
    end else if (at_marker) begin
      if (state == ST_CONFIRM) begin
        state_next = marker_good ? ST_LOCKED : ST_HUNT;
      end else if (!marker_good && (marker_other_id || (bad_count == BAD_W'(BAD_LIMIT - 1)))) begin
        state_next = ST_HUNT;
      end
    end else if (take_hit) begin
      state_next = ST_CONFIRM;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HUNT;
      offset <= '0;
      beat_count <= '0;
      expected_seq <= '0;
      lane_id <= '0;
      bad_count <= '0;
    end else begin
      state <= state_next;
      if (soft_reset) begin
        offset <= '0;
        beat_count <= '0;
        expected_seq <= '0;
        lane_id <= '0;
        bad_count <= '0;
      end else if (take_hit) begin
        offset <= hit_offset;
        beat_count <= COUNT_AFTER_HIT;
        expected_seq <= hit_seq + SEQ_W'(1);
        lane_id <= hit_id;
        bad_count <= '0;
      end else if (state != ST_HUNT) begin
        beat_count <= (beat_count == COUNT_W'(CFG.MARKER_PERIOD - 1)) ? '0 : beat_count + COUNT_W'(1);
        if (at_marker) begin
          expected_seq <= expected_seq + SEQ_W'(1);
          bad_count <= marker_good ? '0 : bad_count + BAD_W'(1);
        end
      end
    end
  end

  // Aligned output. The marker tag follows the locked position, so a damaged
  // marker is still removed, and the good tag tells the deskew whether its
  // sequence count was received.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_marker <= 1'b0;
      out_marker_good <= 1'b0;
      seq_now <= '0;
    end else begin
      out_valid <= aligned_valid && (state_next == ST_LOCKED) && !stray_erase;
      out_marker <= aligned_valid && at_marker && (state_next == ST_LOCKED) && !stray_erase;
      out_marker_good <= aligned_valid && at_marker && marker_good &&
          (state_next == ST_LOCKED) && !stray_erase;
      if (soft_reset) begin
        seq_now <= '0;
      end else if (at_marker) begin
        seq_now <= expected_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= aligned;
  end

  assign out_seq = seq_now;
  assign locked = (state == ST_LOCKED);
  assign locked_next = (state_next == ST_LOCKED);
  assign marker_id = lane_id;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_marker <= 1'b0;
      bad_marker  <= 1'b0;
      crc_error   <= 1'b0;
      lock_loss   <= 1'b0;
      id_mismatch <= 1'b0;
    end else begin
      good_marker <= !drop && ((at_marker && marker_good) || take_hit);
      bad_marker <= !drop && at_marker && (state == ST_LOCKED) && !marker_good;
      crc_error <= !drop && at_marker && (state == ST_LOCKED) && aligned_valid &&
          header_sync_ok && !header_crc_ok;
      id_mismatch <= !drop && at_marker && (state == ST_LOCKED) && !marker_good && marker_other_id;
      lock_loss <= (state == ST_LOCKED) && (state_next == ST_HUNT) && !soft_reset;
    end
  end

`ifndef SYNTHESIS
  marker_beat_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_marker |-> out_valid);

  good_tag_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n) out_marker_good |-> out_marker);

  stray_marker_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) stray_drop |=> !locked);

  stray_marker_erased :
  assert property (@(posedge clk) disable iff (!rst_n) stray_sync |=> !out_valid ##1 !out_valid
      ##1 !out_valid);

  lock_needs_confirm :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state != ST_LOCKED) ##1 (state == ST_LOCKED) |-> $past(
      state == ST_CONFIRM
  ));

  locked_next_leads :
  assert property (@(posedge clk) disable iff (!rst_n) locked_next |=> locked);

  lock_loss_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss |-> !locked);

  drop_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> !locked);

  one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !(good_marker && bad_marker));

  mismatch_is_bad :
  assert property (@(posedge clk) disable iff (!rst_n) id_mismatch |-> (bad_marker && lock_loss));
`endif

endmodule
