// =============================================================================
// tb_obuf.sv
// Output buffer test against a sample-queue packer model
// =============================================================================

module tb_obuf;

  import urn_tdmr_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int unsigned DEPTH = 128;

  logic                 clk;
  logic                 rst_n;
  urn_out_beat_t        out_beat;
  logic                 tvalid;
  logic                 tready;
  logic          [63:0] tdata;
  logic          [ 7:0] tkeep;
  logic          [ 2:0] tuser;
  logic                 tlast;
  logic                 overflow;
  logic                 drop;

  initial clk = 1'b0;
  always #1 clk = !clk;

  urn_obuf dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .out_i           (out_beat),
    .m_axis_tvalid_o (tvalid),
    .m_axis_tready_i (tready),
    .m_axis_tdata_o  (tdata),
    .m_axis_tkeep_o  (tkeep),
    .m_axis_tuser_o  (tuser),
    .m_axis_tlast_o  (tlast),
    .overflow_o      (overflow),
    .drop_o          (drop)
  );

  // ===========================================================================
  // Beats and sectors
  // ===========================================================================

  typedef struct packed {
    logic        last;
    logic [2:0]  user;
    logic [7:0]  keep;
    logic [63:0] data;
  } axis_t;

  typedef enum int {
    KIND_DONE,
    KIND_NO_SYNC,
    KIND_ABORT
  } kind_e;

  typedef enum int {
    RATE_ANY,
    RATE_HIGH,
    RATE_FULL,
    RATE_LOW
  } rate_e;

  urn_out_beat_t in_q          [$];
  axis_t         exp_q         [$] [$];
  axis_t         got_q         [$];

  int unsigned   errors;
  int unsigned   drop_seen;
  int unsigned   overflow_seen;
  int unsigned   sectors_sent;

  // ===========================================================================
  // Packer model, one sample at a time
  // ===========================================================================

  // Samples of one sector in order. data_first is the index of the first data
  // bit or -1, and a normal close ends on the last sample.
  function automatic void model_sector(byte samples[$], bit erase[$], int data_first,
                                       bit abort_close, ref axis_t beats[$]);
    axis_t beat;
    int    fill;
    bit    first;
    bit    any_erase;
    int    beat_first;

    beats.delete();
    beat       = '0;
    fill       = 0;
    first      = 1'b1;
    any_erase  = 1'b0;
    beat_first = 0;

    for (int i = 0; i < samples.size(); i++) begin
      if (i == data_first && fill > 0) begin
        model_emit(beat, fill, first, any_erase, beat_first == data_first, 1'b0, 1'b0, beats);
      end
      if (fill == 0) begin
        beat_first = i;
      end
      beat.data[8*fill+:8] = samples[i];
      any_erase            = any_erase || erase[i];
      fill++;
      if (fill == 8 && !(!abort_close && i == samples.size() - 1)) begin
        model_emit(beat, fill, first, any_erase, beat_first == data_first, 1'b0, 1'b0, beats);
      end
    end
    model_emit(beat, fill, first, any_erase, fill > 0 && beat_first == data_first, 1'b1,
               abort_close, beats);
  endfunction

  function automatic void model_emit(ref axis_t beat, ref int fill, ref bit first,
                                     ref bit any_erase, input bit sync, input bit last,
                                     input bit close_err, ref axis_t beats[$]);
    beat.keep = 8'((16'd1 << fill) - 16'd1);
    beat.user = {any_erase || (last && close_err), sync, first};
    beat.last = last;
    beats.push_back(beat);
    beat      = '0;
    fill      = 0;
    first     = 1'b0;
    any_erase = 1'b0;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int pick_n(rate_e rate);
    case (rate)
      RATE_HIGH: return ($urandom_range(99) < 85) ? 8 : 7;
      RATE_FULL: return 8;
      RATE_LOW:  return $urandom_range(4, 3);
      default:   return $urandom_range(8);
    endcase
  endfunction

  // one sector into the input queue and its beats into the expected queue
  function automatic void add_sector(kind_e kind, int length, rate_e rate, int gap);
    byte           samples    [$];
    bit            erase      [$];
    int            data_first;
    int            index;
    int            n;
    urn_out_beat_t beat;
    axis_t         beats      [$];

    if (kind == KIND_DONE && length < 8) begin
      length = 8;
    end
    if (kind == KIND_NO_SYNC && length < 1) begin
      length = 1;
    end
    for (int i = 0; i < length; i++) begin
      samples.push_back(byte'($urandom));
      erase.push_back($urandom_range(63) == 0);
    end

    data_first = -1;
    if (kind == KIND_DONE) begin
      data_first = $urandom_range(length - 8);
    end else if (kind == KIND_ABORT && length > 0 && $urandom_range(1)) begin
      data_first = $urandom_range(length - 1);
    end

    // split into beats
    index    = 0;
    beat     = '0;
    beat.sos = 1'b1;
    while (index < length) begin
      n = pick_n(rate);
      if (index + n >= length) begin
        n          = length - index;
        beat.close = (kind != KIND_ABORT);
      end
      beat.n = cnt_t'(n);
      for (int lane = 0; lane < n; lane++) begin
        beat.sample[lane] = samples[index+lane];
        beat.erase[lane]  = erase[index+lane];
      end
      for (int lane = n; lane < LANES; lane++) begin
        beat.sample[lane] = out_sample_t'($urandom);
        beat.erase[lane]  = 1'($urandom);
      end
      if (data_first >= index && data_first < index + n) begin
        beat.data_start = 1'b1;
        beat.data_lane  = LANE_IDX_W'(data_first - index);
      end
      in_q.push_back(beat);
      index += n;
      beat = '0;
    end
    if (kind == KIND_ABORT) begin
      beat.sos       = (length == 0);
      beat.close     = 1'b1;
      beat.close_err = 1'b1;
      in_q.push_back(beat);
    end

    // end marker and gap
    beat = '0;
    for (int i = 0; i <= gap; i++) begin
      in_q.push_back(beat);
    end

    model_sector(samples, erase, data_first, kind == KIND_ABORT, beats);
    exp_q.push_back(beats);
    sectors_sent++;
  endfunction

  function automatic void add_random_sector(rate_e rate, int max_length);
    int    choice;
    kind_e kind;
    choice = $urandom_range(9);
    kind   = (choice < 6) ? KIND_DONE : (choice < 8) ? KIND_NO_SYNC : KIND_ABORT;
    add_sector(kind, $urandom_range(max_length, 1), rate, $urandom_range(6));
  endfunction

  // drive one input beat per cycle
  always @(posedge clk) begin
    if (rst_n && in_q.size() > 0) begin
      out_beat <= in_q.pop_front();
    end else begin
      out_beat <= '0;
    end
  end

  // ===========================================================================
  // Watchdog and error limit
  // ===========================================================================

  // A step of the test is an input beat taken or a drain that ended. A run
  // with no step for StallLimit cycles, or with ErrorLimit errors, stops.
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned ErrorLimit = 20;

  int unsigned since_step;
  bit          step_done;

  always @(posedge clk) begin
    if ((rst_n && in_q.size() > 0) || step_done) begin
      since_step = 0;
      step_done  = 1'b0;
    end else begin
      since_step++;
    end
    if (since_step > StallLimit) begin
      $fatal(1, "tb_obuf: no progress for %0d cycles", StallLimit);
    end
  end

  always @(errors) begin
    if (errors >= ErrorLimit) begin
      $fatal(1, "tb_obuf: stopped after %0d errors", errors);
    end
  end

  // ===========================================================================
  // AXI4-Stream sink and event counts
  // ===========================================================================

  typedef enum int {
    READY_ALWAYS,
    READY_STALLS,
    READY_HEAVY,
    READY_HOLD
  } ready_e;

  ready_e      ready_mode;
  int unsigned stall_left;
  int unsigned stall_gap;
  axis_t       held_beat;
  logic        held_valid;

  // cycles with a full skid queue, so the test shows it reached them
  int unsigned skid_full_seen;

  always @(posedge clk) begin
    if (rst_n && dut.skid_cnt_q == 2'd2) begin
      skid_full_seen++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tready     <= 1'b0;
      held_valid <= 1'b0;
      stall_left <= 0;
    end else begin
      if (tvalid && tready) begin
        got_q.push_back({tlast, tuser, tkeep, tdata});
      end

      // stability while tready is low
      if (held_valid && tvalid && held_beat != {tlast, tuser, tkeep, tdata}) begin
        $error("AXI beat changed while tready was low");
        errors++;
      end
      held_valid <= tvalid && !tready;
      held_beat  <= {tlast, tuser, tkeep, tdata};

      if (drop) begin
        drop_seen++;
      end
      if (overflow) begin
        overflow_seen++;
      end

      case (ready_mode)
        READY_ALWAYS: tready <= 1'b1;
        READY_HOLD:   tready <= 1'b0;
        READY_HEAVY:  tready <= ($urandom_range(99) < 45);
        default: begin
          // isolated 64-cycle stalls
          if (stall_left > 0) begin
            tready     <= 1'b0;
            stall_left <= stall_left - 1;
          end else if (stall_gap == 0) begin
            tready     <= 1'b0;
            stall_left <= 63;
            stall_gap  <= 4000;
          end else begin
            tready    <= 1'b1;
            stall_gap <= stall_gap - 1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (in_q.size() == 0 && !tvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    step_done = 1'b1;
  endtask

  function automatic bit is_marker(axis_t beat);
    return beat.keep == '0 && beat.data == '0 && beat.user == 3'b101 && beat.last;
  endfunction

  // compare delivered sectors with the model, return beats dropped and sectors hit
  task automatic check_stream(string phase, bit loss_allowed, output int dropped, output int hit,
                              output int lost);
    axis_t delivered[$];
    axis_t expected [$];
    axis_t closing;
    int    sector;
    int    k;

    dropped = 0;
    hit     = 0;
    lost    = 0;
    sector  = 0;
    while (exp_q.size() > 0) begin
      expected = exp_q.pop_front();
      delivered.delete();
      while (got_q.size() > 0) begin
        delivered.push_back(got_q.pop_front());
        if (delivered[$].last) begin
          break;
        end
      end
      if (delivered.size() == 0 || !delivered[$].last) begin
        $error("%s: sector %0d missing from the stream", phase, sector);
        errors++;
        return;
      end

      if (delivered == expected) begin
        // delivered whole
      end else if (loss_allowed && delivered.size() == 1 && is_marker(delivered[0])) begin
        dropped += expected.size();
        hit++;
        lost++;
      end else if (loss_allowed && delivered.size() < expected.size()) begin
        k               = delivered.size() - 1;
        closing         = expected[k];
        closing.last    = 1'b1;
        closing.user[2] = 1'b1;
        for (int i = 0; i < k; i++) begin
          if (delivered[i] != expected[i]) begin
            $error("%s: sector %0d beat %0d differs", phase, sector, i);
            errors++;
          end
        end
        if (delivered[k] != closing) begin
          $error("%s: sector %0d overflow beat %0d is %h, expected %h", phase, sector, k,
                 delivered[k], closing);
          errors++;
        end
        dropped += expected.size() - k - 1;
        hit++;
      end else begin
        $error("%s: sector %0d has %0d beats, expected %0d", phase, sector, delivered.size(),
               expected.size());
        for (int i = 0; i < delivered.size() && i < expected.size(); i++) begin
          if (delivered[i] != expected[i]) begin
            $display("  beat %0d got %h expected %h", i, delivered[i], expected[i]);
            break;
          end
        end
        errors++;
      end
      sector++;
    end
    if (got_q.size() != 0) begin
      $error("%s: %0d beats beyond the last sector", phase, got_q.size());
      errors++;
    end
  endtask

  int unsigned drops_before;
  int unsigned overflows_before;

  function automatic void start_phase();
    drops_before     = drop_seen;
    overflows_before = overflow_seen;
  endfunction

  task automatic run_phase(string phase, ready_e mode, bit loss_allowed, int expect_hit,
                           int expect_lost);
    int dropped;
    int hit;
    int lost;
    ready_mode = mode;
    while (in_q.size() > 0) begin
      @(posedge clk);
    end
    ready_mode = READY_ALWAYS;
    wait_idle();

    check_stream(phase, loss_allowed, dropped, hit, lost);
    if (drop_seen - drops_before != dropped) begin
      $error("%s: drop_o pulsed %0d times, model %0d", phase, drop_seen - drops_before, dropped);
      errors++;
    end
    if (overflow_seen - overflows_before != hit) begin
      $error("%s: overflow_o pulsed %0d times for %0d sectors", phase,
             overflow_seen - overflows_before, hit);
      errors++;
    end
    if ((expect_hit > 0 && hit < expect_hit) || (expect_hit == 0 && hit != 0)) begin
      $error("%s: %0d sectors overflowed, expected %0d", phase, hit, expect_hit);
      errors++;
    end
    if (expect_lost >= 0 && lost != expect_lost) begin
      $error("%s: %0d sectors lost, expected %0d", phase, lost, expect_lost);
      errors++;
    end
    $display("%s: %0d sectors checked, %0d overflowed (%0d lost), %0d beats dropped", phase,
             sectors_sent, hit, lost, dropped);
    sectors_sent = 0;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  initial begin
    errors         = 0;
    skid_full_seen = 0;
    drop_seen      = 0;
    overflow_seen = 0;
    sectors_sent  = 0;
    stall_gap     = 500;
    ready_mode    = READY_ALWAYS;
    rst_n         = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // a full beat on out_i in cycle t is on the port in cycle t + 3
    start_phase();
    add_sector(KIND_NO_SYNC, 8, RATE_FULL, 1);
    #0.5;
    while (out_beat.n == '0) begin
      @(posedge clk);
      #0.5;
    end
    repeat (2) @(posedge clk);
    #0.5;
    if (tvalid !== 1'b0) begin
      $error("latency: beat on the port before cycle t + 3");
      errors++;
    end
    @(posedge clk);
    #0.5;
    if (tvalid !== 1'b1) begin
      $error("latency: beat not on the port in cycle t + 3");
      errors++;
    end
    run_phase("latency", READY_ALWAYS, 1'b0, 0, 0);

    // every rate, lane and close position, no backpressure
    start_phase();
    for (int s = 0; s < 300; s++) begin
      add_random_sector(RATE_ANY, 120);
    end
    for (int s = 0; s < 60; s++) begin
      add_random_sector(RATE_HIGH, 200);
    end
    for (int s = 0; s < 40; s++) begin
      add_sector(KIND_ABORT, 0, RATE_ANY, 1);
    end

    // short sectors back to back at the highest rate fill the skid queue
    for (int s = 0; s < 1000; s++) begin
      add_sector(KIND_DONE, $urandom_range(100, 8), RATE_HIGH, 0);
    end
    run_phase("random", READY_ALWAYS, 1'b0, 0, 0);

    // isolated 64-beat stalls at the highest rate, nothing may be lost
    start_phase();
    for (int s = 0; s < 8; s++) begin
      add_sector(KIND_DONE, 12000 + $urandom_range(4000), RATE_HIGH, 1 + $urandom_range(3));
    end
    run_phase("stalls", READY_STALLS, 1'b0, 0, 0);

    // heavy random backpressure, overflow expected and reported
    start_phase();
    for (int s = 0; s < 40; s++) begin
      add_random_sector(RATE_HIGH, 3000);
    end
    for (int s = 0; s < 40; s++) begin
      add_random_sector(RATE_ANY, 400);
    end
    run_phase("heavy", READY_HEAVY, 1'b1, 1, -1);

    // Sector A fills the FIFO exactly: one beat in the output register, 127
    // beats, and its closing beat in the last entry. B and C start during the
    // stall and must each leave a marker, and D after it runs normally.
    start_phase();
    ready_mode = READY_HOLD;
    repeat (4) @(posedge clk);
    add_sector(KIND_NO_SYNC, 129 * 8, RATE_HIGH, 3);
    add_sector(KIND_ABORT, 30, RATE_ANY, 70);
    add_sector(KIND_DONE, 100, RATE_ANY, 70);
    while (in_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (tvalid !== 1'b1 || dut.ram_cnt_q + 8'(dut.skid_cnt_q) != 8'(DEPTH)) begin
      $error("review case: FIFO holds %0d beats, expected %0d", dut.ram_cnt_q, DEPTH);
      errors++;
    end
    ready_mode = READY_ALWAYS;
    repeat (20) @(posedge clk);
    add_sector(KIND_DONE, 300, RATE_ANY, 3);
    run_phase("after-overflow", READY_ALWAYS, 1'b1, 2, 2);

    // the same with A closed early by the last entry
    start_phase();
    ready_mode = READY_HOLD;
    repeat (4) @(posedge clk);
    add_sector(KIND_DONE, 200 * 8, RATE_HIGH, 3);
    add_sector(KIND_ABORT, 10, RATE_ANY, 70);
    while (in_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    ready_mode = READY_ALWAYS;
    repeat (20) @(posedge clk);
    add_sector(KIND_DONE, 300, RATE_ANY, 3);
    run_phase("early-close", READY_ALWAYS, 1'b1, 2, 1);

    // B's first beat finds one free entry, so it is admitted alone with tlast
    // and erasure, and C after the stall runs normally
    start_phase();
    ready_mode = READY_HOLD;
    repeat (4) @(posedge clk);
    add_sector(KIND_NO_SYNC, 128 * 8, RATE_HIGH, 3);
    add_sector(KIND_DONE, 100, RATE_ANY, 70);
    while (in_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (tvalid !== 1'b1 || dut.ram_cnt_q + 8'(dut.skid_cnt_q) != 8'(DEPTH)) begin
      $error("first-beat case: FIFO holds %0d beats, expected %0d", dut.ram_cnt_q, DEPTH);
      errors++;
    end
    ready_mode = READY_ALWAYS;
    repeat (20) @(posedge clk);
    add_sector(KIND_DONE, 300, RATE_ANY, 3);
    run_phase("first-beat", READY_ALWAYS, 1'b1, 1, 0);

    // reset under backpressure, then a sector from the first cycle after it
    for (int s = 0; s < 30; s++) begin
      add_random_sector(RATE_HIGH, 2000);
    end
    ready_mode = READY_HEAVY;
    repeat (3000) @(posedge clk);
    #0.3 rst_n = 1'b0;
    in_q.delete();
    repeat (3) @(posedge clk);
    #0.3;
    if (tvalid !== 1'b0) begin
      $error("reset: tvalid high during reset");
      errors++;
    end
    exp_q.delete();
    got_q.delete();
    sectors_sent = 0;
    ready_mode   = READY_ALWAYS;
    for (int s = 0; s < 40; s++) begin
      add_random_sector(RATE_ANY, 300);
    end
    start_phase();
    rst_n = 1'b1;
    run_phase("reset", READY_ALWAYS, 1'b0, 0, 0);

    $display("skid queue full in %0d cycles", skid_full_seen);
    if (skid_full_seen == 0) begin
      $error("the skid queue never filled");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_obuf");
    end else begin
      $display("FAIL tb_obuf: %0d errors", errors);
      $fatal(1, "tb_obuf failed");
    end
    $finish;
  end

endmodule
