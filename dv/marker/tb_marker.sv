// Marker unit test: lock, drop, ID mismatch, hunt with an expected ID, CRC
// errors, slips, markers away from the locked position, signal loss and a
// false-lock run, checked cycle by cycle against a symbol-serial reference
// of the marker lock rules.
module tb_marker #(
    parameter int unsigned P_SYMBOLS = 32,
    parameter int unsigned PERIOD = 64,
    parameter int unsigned SHIFT = 0,
    parameter int unsigned MARKERS = 60,
    parameter int unsigned SILENT_PERIODS = 40
);

  import ajr_pkg::*;

  function automatic ajr_cfg_t make_cfg();
    ajr_cfg_t cfg;
    cfg = ajr_cfg_small(4, P_SYMBOLS, 8);
    cfg.MARKER_PERIOD = PERIOD;
    return cfg;
  endfunction

  localparam ajr_cfg_t CFG = make_cfg();
  localparam int unsigned P = P_SYMBOLS;
  localparam int unsigned TX_MARKER_PHASE = 5;
  localparam int unsigned TOTAL_BEATS = (MARKERS + SILENT_PERIODS + 2) * PERIOD;
  localparam int unsigned WATCHDOG = TOTAL_BEATS + 1000;

  typedef enum int {
    ST_HUNT,
    ST_CONFIRM,
    ST_LOCKED
  } ref_state_e;

  typedef enum int {
    M_GOOD,
    M_BAD_CRC,
    M_BAD_SYNC,
    M_BAD_SEQ,
    M_INNER,
    M_NONE
  } marker_kind_e;

  // Extra headers in a payload beat, a third of a period after the marker
  typedef enum int {
    X_FULL,
    X_BAD_CRC
  } extra_kind_e;

  localparam int unsigned EXTRA_PHASE = TX_MARKER_PHASE + PERIOD / 3;
  localparam int unsigned EXTRA_SHIFT = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic in_valid = 1'b0;
  logic [P-1:0][SYM_W-1:0] in_data = '0;
  logic force_unlock = 1'b0;
  logic hunt_restart = 1'b0;
  logic [LANE_ID_W-1:0] hunt_id = '0;
  logic hunt_id_valid = 1'b0;

  logic out_valid;
  logic [P-1:0][SYM_W-1:0] out_data;
  logic out_marker;
  logic out_marker_good;
  logic [SEQ_W-1:0] out_seq;
  logic locked;
  logic [LANE_ID_W-1:0] marker_id;
  logic good_marker;
  logic locked_next;
  logic bad_marker;
  logic crc_error;
  logic lock_loss;
  logic id_mismatch;

  ajr_marker #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (soft_reset),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .force_unlock (force_unlock),
      .hunt_restart (hunt_restart),
      .hunt_id      (hunt_id),
      .hunt_id_valid(hunt_id_valid),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_marker   (out_marker),
      .out_marker_good(out_marker_good),
      .out_seq      (out_seq),
      .locked       (locked),
      .locked_next  (locked_next),
      .marker_id    (marker_id),
      .good_marker  (good_marker),
      .bad_marker   (bad_marker),
      .crc_error    (crc_error),
      .lock_loss    (lock_loss),
      .id_mismatch  (id_mismatch)
  );

  always #1 clk = ~clk;

  // Partner: PRBS31 payload and markers as a symbol stream
  bit [30:0] prbs = 31'h1234567;
  byte unsigned tx_queue[$];
  int tx_beat = 0;
  int unsigned tx_id = 3;
  int unsigned tx_seq = 17;
  marker_kind_e plan[int];
  extra_kind_e extra[int];

  function automatic logic [1:0] prbs_symbol();
    logic [1:0] s;
    for (int b = 0; b < 2; b++) begin
      s[b] = prbs[30] ^ prbs[27];
      prbs = {prbs[29:0], s[b]};
    end
    return s;
  endfunction

  function automatic logic [7:0] crc8(logic [11:0] message);
    logic [7:0] c = 8'hFF;
    for (int i = 11; i >= 0; i--) begin
      if (c[7] ^ message[i]) c = {c[6:0], 1'b0} ^ 8'h07;
      else c = {c[6:0], 1'b0};
    end
    return c;
  endfunction

  function automatic void send_beat();
    int marker_index;
    marker_kind_e kind;
    logic [31:0] header;
    if ((tx_beat % PERIOD) == EXTRA_PHASE && extra.exists(tx_beat / PERIOD)) begin
      // A header at a shifted offset inside payload, running on into the
      // next beat where P is short
      header = {MARKER_SYNC, tx_id[3:0], 8'(tx_seq + 50), crc8({tx_id[3:0], 8'(tx_seq + 50)})};
      if (extra[tx_beat/PERIOD] == X_BAD_CRC) header[0] = ~header[0];
      for (int k = 0; k < 2 * P; k++) begin
        if (k >= EXTRA_SHIFT && k < EXTRA_SHIFT + 32)
          tx_queue.push_back(header[31-(k-EXTRA_SHIFT)] ? SYM_P3 : SYM_M3);
        else tx_queue.push_back(prbs_symbol());
      end
      tx_beat++;
    end else if ((tx_beat % PERIOD) == TX_MARKER_PHASE) begin
      marker_index = tx_beat / PERIOD;
      kind = plan.exists(marker_index) ? plan[marker_index] : M_GOOD;
      if (kind == M_NONE) begin
        for (int k = 0; k < P; k++) tx_queue.push_back(prbs_symbol());
      end else begin
        header = {MARKER_SYNC, tx_id[3:0], tx_seq[7:0], crc8({tx_id[3:0], tx_seq[7:0]})};
        if (kind == M_BAD_CRC) header[0] = ~header[0];
        if (kind == M_BAD_SYNC) header[31] = 1'b0;
        if (kind == M_BAD_SEQ) begin
          header[15:8] = header[15:8] + 8'd9;
          header[7:0]  = crc8({tx_id[3:0], header[15:8]});
        end
        for (int k = 0; k < P; k++) begin
          if (k < 32) tx_queue.push_back(header[31-k] ? SYM_P3 : SYM_M3);
          else tx_queue.push_back((k % 2 == 0) ? SYM_P3 : SYM_M3);
        end
        if (kind == M_INNER) tx_queue[tx_queue.size()-P+20] = SYM_P1;
      end
      tx_seq = (tx_seq + 1) % 256;
    end else begin
      for (int k = 0; k < P; k++) tx_queue.push_back(prbs_symbol());
    end
    tx_beat++;
  endfunction

  // Everything the DUT received, symbol by symbol, and its valid per beat
  byte unsigned rx[];
  bit rx_valid[];

  // Reference of the lock rules
  ref_state_e ref_state = ST_HUNT;
  int ref_offset = 0;
  int ref_next_check = 0;
  int unsigned ref_expected_seq = 0;
  int unsigned ref_id = 0;
  int ref_bad = 0;
  int unsigned ref_seq_now = 0;
  bit hit_pending = 0;
  int hit_beat = 0;
  int hit_offset = 0;
  int unsigned hit_id = 0;
  int unsigned hit_seq = 0;
  bit ref_hunt_id_valid = 0;
  int unsigned ref_hunt_id = 0;

  // Expected registered outputs by the cycle they show
  typedef struct packed {
    bit good;
    bit bad;
    bit crc;
    bit loss;
    bit mismatch;
  } events_t;
  events_t expect_events[int];
  bit expect_locked[int];
  bit expect_marker[int];
  bit expect_marker_good[int];
  bit expect_erased[int];
  bit stray_full_pending = 0;
  int stray_count = 0;
  int expect_offset[int];
  int unsigned expect_seq[int];
  int unsigned expect_id[int];

  typedef struct {
    bit framed;
    bit crc_ok;
    int unsigned id;
    int unsigned seq;
  } header_t;

  function automatic header_t read_header(int start);
    header_t h;
    logic [31:0] bits;
    h.framed = 0;
    for (int j = 0; j < 32; j++) begin
      if (rx[start+j] != SYM_P3 && rx[start+j] != SYM_M3) return h;
      bits[31-j] = (rx[start+j] == SYM_P3);
    end
    if (bits[31:20] != MARKER_SYNC) return h;
    h.framed = 1;
    h.id = bits[19:16];
    h.seq = bits[15:8];
    h.crc_ok = (bits[7:0] == crc8(bits[19:8]));
    return h;
  endfunction

  function automatic void add_event(int cycle, int kind);
    events_t e;
    e = expect_events.exists(cycle) ? expect_events[cycle] : '0;
    case (kind)
      0: e.good = 1;
      1: e.bad = 1;
      2: e.crc = 1;
      3: e.loss = 1;
      default: e.mismatch = 1;
    endcase
    expect_events[cycle] = e;
  endfunction

  // One DUT cycle of the reference. Beat c - 2 is checked at its expected
  // position and a search hit in beat c - 3 is taken, as documented.
  function automatic void reference_cycle(int c, bit drop, bit quiet_drop);
    int b;
    header_t h;
    bit good;
    bit marker_now;
    bit stray_drop;
    bit stray_sync;
    bit stray_full;
    bit was_locked;
    bit due;
    bit rest;
    bit seen;
    b = c - 2;
    marker_now = 0;
    good = 0;

    // Headers in beat c - 1 away from the locked position, against the lock
    // of this cycle. While the expected marker is there, the rest of its
    // block is not watched.
    was_locked = (ref_state == ST_LOCKED);
    stray_drop = stray_full_pending && was_locked;
    stray_full_pending = 0;
    stray_sync = 0;
    stray_full = 0;
    if (was_locked && rx_valid[c-1] && rx_valid[c]) begin
      due = (ref_next_check == c - 1);
      rest = (ref_next_check == c - 2);
      seen = rest && rx_valid[c-2] && read_header((c - 2) * P + ref_offset).framed;
      if (due) due = read_header((c - 1) * P + ref_offset).framed;
      for (int o = 0; o < P; o++) begin
        if ((due && o >= ref_offset) || (seen && o < ref_offset)) continue;
        h = read_header((c - 1) * P + o);
        if (h.framed) stray_sync = 1;
        if (h.framed && h.crc_ok) stray_full = 1;
      end
    end
    if (stray_sync) begin
      stray_count++;
      for (int k = 1; k <= 3; k++) expect_erased[c+k] = 1;
    end
    stray_full_pending = stray_full;

    if (drop) begin
      if (ref_state == ST_LOCKED && !quiet_drop) add_event(c + 1, 3);
      ref_state   = ST_HUNT;
      hit_pending = 0;
      if (quiet_drop) ref_seq_now = 0;
    end else if (ref_state != ST_HUNT && b == ref_next_check) begin
      h = read_header(b * P + ref_offset);
      if (!(rx_valid[b] && rx_valid[b+1])) h.framed = 0;
      good = h.framed && h.crc_ok && h.id == ref_id && h.seq == ref_expected_seq &&
          (!ref_hunt_id_valid || h.id == ref_hunt_id);
      ref_seq_now = ref_expected_seq;
      ref_next_check = b + PERIOD;
      if (ref_state == ST_CONFIRM) begin
        if (good) begin
          ref_state = ST_LOCKED;
          ref_bad   = 0;
          add_event(c + 1, 0);
          marker_now = 1;
        end else begin
          ref_state = ST_HUNT;
        end
      end else begin
        if (good) begin
          ref_bad = 0;
          add_event(c + 1, 0);
          marker_now = 1;
        end else begin
          add_event(c + 1, 1);
          if (h.framed && !h.crc_ok) add_event(c + 1, 2);
          if (h.framed && h.crc_ok && h.id != ref_id) begin
            add_event(c + 1, 4);
            add_event(c + 1, 3);
            ref_state = ST_HUNT;
          end else begin
            // A bad marker keeps the lock and its position tag, without
            // the good tag
            ref_bad++;
            marker_now = 1;
            if (ref_bad == 4) begin
              add_event(c + 1, 3);
              ref_state = ST_HUNT;
              marker_now = 0;
            end
          end
        end
      end
      ref_expected_seq = (ref_expected_seq + 1) % 256;
    end else if (ref_state == ST_HUNT && hit_pending) begin
      ref_state = ST_CONFIRM;
      ref_offset = hit_offset;
      ref_id = hit_id;
      ref_expected_seq = (hit_seq + 1) % 256;
      ref_next_check = hit_beat + PERIOD;
      add_event(c + 1, 0);
    end
    hit_pending = 0;

    // A full header away from the position drops the lock
    if (!drop && stray_drop) begin
      if (ref_state == ST_LOCKED) add_event(c + 1, 3);
      ref_state  = ST_HUNT;
      marker_now = 0;
    end

    // Output of the beat at the aligned stage this cycle
    expect_locked[c+1] = (ref_state == ST_LOCKED);
    if (expect_erased.exists(c + 1)) marker_now = 0;
    expect_marker[c+1] = marker_now && rx_valid[b] && rx_valid[b+1];
    expect_marker_good[c+1] = expect_marker[c+1] && good;
    expect_offset[c+1] = ref_offset;
    expect_seq[c+1] = ref_seq_now;
    expect_id[c+1] = ref_id;

    // Serial search of beat c - 2 for the next cycle
    if (!drop && rx_valid[b] && rx_valid[b+1]) begin
      for (int o = 0; o < P; o++) begin
        h = read_header(b * P + o);
        if (h.framed && h.crc_ok && (!ref_hunt_id_valid || h.id == ref_hunt_id)) begin
          hit_pending = 1;
          hit_beat = b;
          hit_offset = o;
          hit_id = h.id;
          hit_seq = h.seq;
          break;
        end
      end
    end
  endfunction

  int cycle = 0;
  int errors = 0;
  int good_count = 0;
  int lock_count = 0;
  int data_checks = 0;
  int silent_start;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("cycle %0d: %s", cycle, what);
  endtask

  // Drops and restarts, placed away from marker beats
  function automatic bit drop_slot(int c);
    return ((c - TX_MARKER_PHASE) % PERIOD) == PERIOD / 2;
  endfunction

  int marker_offset_in;
  bit drop_now;
  bit quiet;
  int signal_loss_left = 0;
  int unsigned seed = 1;
  int unsigned shift = SHIFT;

  initial begin
    rx = new[TOTAL_BEATS * P + 4 * P];
    rx_valid = new[TOTAL_BEATS + 4];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("shift=%d", shift));
    prbs = 31'(seed * 2654435761) | 31'h1;

    // Marker plan
    plan[3] = M_BAD_CRC;
    plan[5] = M_BAD_SYNC;
    plan[6] = M_BAD_SEQ;
    plan[7] = M_INNER;
    plan[8] = M_NONE;
    plan[14] = M_BAD_SEQ;
    plan[15] = M_BAD_CRC;
    plan[16] = M_BAD_CRC;
    plan[40] = M_BAD_CRC;
    plan[41] = M_BAD_SYNC;
    extra[26] = X_BAD_CRC;
    extra[33] = X_FULL;
    for (int m = MARKERS; m < MARKERS + SILENT_PERIODS + 4; m++) plan[m] = M_NONE;
    silent_start = (MARKERS + 5) * PERIOD;

    for (int k = 0; k < shift; k++) tx_queue.push_back(prbs_symbol());
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < TOTAL_BEATS; cycle++) begin
      @(negedge clk);
      if (cycle > WATCHDOG) begin
        $display("watchdog");
        $display("TEST FAILED");
        $fatal(1);
      end

      // Scenario
      drop_now = 0;
      quiet = 0;
      force_unlock = 1'b0;
      hunt_restart = 1'b0;
      soft_reset = 1'b0;
      if (cycle == 9 * PERIOD + 3) tx_id = 5;
      if (drop_slot(cycle) && cycle / PERIOD == 20) begin
        hunt_restart = 1'b1;
        hunt_id = 4'd2;
        hunt_id_valid = 1'b1;
        ref_hunt_id_valid = 1;
        ref_hunt_id = 2;
      end
      if (cycle == 23 * PERIOD) tx_id = 2;
      if (cycle == 27 * PERIOD) begin
        hunt_id_valid = 1'b0;
        ref_hunt_id_valid = 0;
      end
      if (cycle == 30 * PERIOD + 20) begin
        for (int k = 0; k < 3; k++) tx_queue.push_back(prbs_symbol());
      end
      if (drop_slot(cycle) && cycle / PERIOD == 36) signal_loss_left = 12;
      if (drop_slot(cycle) && cycle / PERIOD == 44) soft_reset = 1'b1;
      if (drop_slot(cycle) && cycle / PERIOD == 48) force_unlock = 1'b1;
      if (cycle == 52 * PERIOD) tx_seq = (tx_seq + 100) % 256;
      if (signal_loss_left > 0) begin
        signal_loss_left--;
        force_unlock = 1'b1;
      end
      drop_now = force_unlock || hunt_restart || soft_reset;
      quiet = soft_reset;

      // Drive beat `cycle`
      while (tx_queue.size() < 2 * P) send_beat();
      for (int k = 0; k < P; k++) begin
        in_data[k] = 2'(tx_queue.pop_front());
        rx[cycle*P+k] = byte'(in_data[k]);
      end
      in_valid = !(signal_loss_left > 0);
      rx_valid[cycle] = in_valid;

      // Compare what shows this cycle
      if (expect_events.exists(
              cycle
          ) || good_marker || bad_marker || crc_error || lock_loss || id_mismatch) begin
        events_t e;
        e = expect_events.exists(cycle) ? expect_events[cycle] : '0;
        if (e != {good_marker, bad_marker, crc_error, lock_loss, id_mismatch})
          fail($sformatf(
               "events %b, expected %b",
               {
                 good_marker, bad_marker, crc_error, lock_loss, id_mismatch
               },
               e
               ));
      end
      if (good_marker) good_count++;
      if (expect_locked.exists(cycle)) begin
        if (locked != expect_locked[cycle] ||
            out_valid != (expect_locked[cycle] && !expect_erased.exists(cycle)))
          fail($sformatf(
               "locked %b valid %b, expected %b, erased %b",
               locked,
               out_valid,
               expect_locked[cycle],
               expect_erased.exists(cycle)
               ));
        if (out_marker != expect_marker[cycle] || out_marker_good != expect_marker_good[cycle])
          fail($sformatf(
               "out_marker %b good %b, expected %b %b",
               out_marker,
               out_marker_good,
               expect_marker[cycle],
               expect_marker_good[cycle]
               ));
        if (out_valid && expect_locked[cycle]) begin
          if (out_seq != expect_seq[cycle][7:0])
            fail($sformatf("out_seq %0d, expected %0d", out_seq, expect_seq[cycle]));
          if (marker_id != expect_id[cycle][3:0])
            fail($sformatf("marker_id %0d, expected %0d", marker_id, expect_id[cycle]));
          data_checks++;
          for (int k = 0; k < P; k++) begin
            if (out_data[k] != 2'(rx[(cycle-3)*P+expect_offset[cycle]+k])) begin
              fail($sformatf("out_data symbol %0d", k));
              break;
            end
          end
        end
      end
      if (lock_loss) lock_count++;
      if (cycle >= silent_start && (locked || good_marker)) fail("lock on payload without markers");

      if (cycle >= 3) reference_cycle(cycle, drop_now, quiet);
    end

    if (good_count < MARKERS / 2) fail($sformatf("only %0d good markers", good_count));
    if (lock_count < 6) fail($sformatf("only %0d lock losses", lock_count));
    if (stray_count < 2) fail($sformatf("only %0d headers seen away from the lock", stray_count));
    if (data_checks < TOTAL_BEATS / 4)
      fail($sformatf("only %0d aligned beats checked", data_checks));
    $display(
        "good markers %0d, lock losses %0d, stray headers %0d, aligned beats checked %0d, errors %0d",
        good_count, lock_count, stray_count, data_checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
