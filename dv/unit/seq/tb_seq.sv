// =============================================================================
// tb_seq.sv
// Sector sequencer test against a bit-serial model
// =============================================================================

module tb_seq;

  import urn_tdmr_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic            clk;
  logic            rst_n;
  urn_sector_cfg_t cfg;
  urn_comb_beat_t  comb;
  urn_deep_dec_t   deep;
  logic            any_reader;
  urn_out_beat_t   out_beat;
  urn_seq_state_e  state;
  logic            sync_found;
  logic            sector_done;
  logic            abort;
  logic            servo;
  logic            no_sync;

  initial clk = 1'b0;
  always #1 clk = !clk;

  urn_seq dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .comb_i        (comb),
    .deep_i        (deep),
    .any_reader_i  (any_reader),
    .out_o         (out_beat),
    .state_o       (state),
    .sync_found_o  (sync_found),
    .sector_done_o (sector_done),
    .abort_o       (abort),
    .servo_o       (servo),
    .no_sync_o     (no_sync)
  );

  // ===========================================================================
  // Stimulus and expected beats
  // ===========================================================================

  typedef struct {
    urn_comb_beat_t comb;
    logic [7:0]     bits;
    logic           any_reader;
    logic           new_cfg;
    urn_glb_cfg_t   glb;
  } stim_t;

  typedef struct {
    urn_out_beat_t  beat;
    urn_seq_state_e state;
    logic [4:0]     events;  // sync, done, abort, servo, no_sync
  } expect_t;

  stim_t                 stim_q        [$];
  expect_t               exp_q         [$];
  int unsigned           errors;
  int unsigned           checked;
  int unsigned           count_sync;
  int unsigned           count_done;
  int unsigned           count_abort;
  int unsigned           count_servo;
  int unsigned           count_no_sync;

  // ===========================================================================
  // Model
  // ===========================================================================

  urn_glb_cfg_t          m_cfg;
  bit                    m_open;
  bit                    m_search;
  bit                    m_data;
  bit                    m_pending;
  int                    m_left;
  int                    m_pos;
  bit             [31:0] m_hist;
  urn_seq_state_e        m_state;

  function automatic out_sample_t round_sample(comb_sample_t x);
    int value;
    value = (int'(x) + 8) >>> 4;
    if (value > 127) begin
      value = 127;
    end
    return out_sample_t'(value);
  endfunction

  function automatic int distance(bit [31:0] hist, urn_glb_cfg_t glb);
    int length;
    int count;
    length = (glb.sync_len == 0) ? 1 : (glb.sync_len > 32) ? 32 : int'(glb.sync_len);
    count  = 0;
    for (int b = 0; b < length; b++) begin
      count += int'(hist[b] != glb.sync_pattern[b]);
    end
    return count;
  endfunction

  function automatic expect_t model_beat(stim_t s);
    expect_t   e;
    urn_mark_t mark;
    int        n;
    int        preamble;
    int        window_end;
    int        data_len;
    int        found;
    int        closed_at;

    mark       = s.comb.ctl.mark;
    n          = int'(s.comb.ctl.n);
    e.beat     = '0;
    e.state    = SEQ_IDLE;
    e.events   = '0;
    e.beat.sos = mark.sos;
    for (int lane = 0; lane < LANES; lane++) begin
      e.beat.sample[lane] = round_sample(s.comb.sample[lane]);
    end
    e.beat.erase = s.comb.erase;

    if (mark.sos) begin
      m_cfg     = s.glb;
      m_open    = 1;
      m_search  = 1;
      m_data    = 0;
      m_pending = 0;
      m_pos     = 0;
      m_hist    = '0;
    end
    preamble   = int'(m_cfg.preamble_len);
    window_end = preamble + ((m_cfg.sync_window == 0) ? 1 : int'(m_cfg.sync_window));
    data_len   = (m_cfg.data_len < 8) ? 8 : int'(m_cfg.data_len);

    if (!mark.in_sector) begin
      if (mark.eos && m_open) begin
        e.beat.close     = 1;
        e.beat.close_err = 1;
        e.events[1]      = mark.eos_servo;
        e.events[2]      = !mark.eos_servo;
      end
      m_open  = 0;
      m_state = SEQ_IDLE;
    end else if (!s.any_reader) begin
      if (m_open) begin
        e.beat.close     = 1;
        e.beat.close_err = 1;
        e.events[2]      = 1;
      end
      m_open  = 0;
      m_state = SEQ_END;
    end else if (m_open && m_search) begin
      found     = -1;
      closed_at = -1;
      for (int lane = 0; lane < n; lane++) begin
        m_hist = {m_hist[30:0], s.bits[lane]};
        if (found < 0 && closed_at < 0) begin
          if (m_pos + lane >= preamble && m_pos + lane < window_end && distance(
              m_hist, m_cfg
            ) <= int'(m_cfg.sync_tol)) begin
            found = lane;
          end else if (m_pos + lane == window_end - 1) begin
            closed_at = lane;
          end
        end
      end
      e.beat.n = cnt_t'(n);
      if (found >= 0) begin
        e.events[4] = 1;
        m_search    = 0;
        m_data      = 1;
        m_left      = data_len - (n - found - 1);
        if (found + 1 < n) begin
          e.beat.data_start = 1;
          e.beat.data_lane  = LANE_IDX_W'(found + 1);
        end else begin
          m_pending = 1;
        end
        m_state = SEQ_DATA;
      end else if (closed_at >= 0) begin
        e.beat.n     = cnt_t'(closed_at + 1);
        e.beat.close = 1;
        e.events[0]  = 1;
        m_open       = 0;
        m_state      = SEQ_END;
      end else begin
        m_state = (m_pos + n <= preamble) ? SEQ_ACQUIRE : SEQ_SYNC_SEARCH;
      end
    end else if (m_open && m_data) begin
      e.beat.n = cnt_t'(n);
      if (m_pending && n > 0) begin
        e.beat.data_start = 1;
        e.beat.data_lane  = '0;
        m_pending         = 0;
      end
      if (m_left <= n) begin
        e.beat.n     = cnt_t'(m_left);
        e.beat.close = 1;
        e.events[3]  = 1;
        m_open       = 0;
        m_state      = SEQ_END;
      end else begin
        m_left -= n;
      end
    end else begin
      m_state = SEQ_END;
    end
    if (mark.in_sector) begin
      m_pos += n;
    end
    e.state = m_state;
    return e;
  endfunction

  // ===========================================================================
  // Sector generation
  // ===========================================================================

  function automatic void add_gap(int beats);
    stim_t s;
    for (int i = 0; i < beats; i++) begin
      s            = '{default: '0};
      s.comb.ctl.n = cnt_t'($urandom_range(8));
      s.any_reader = 1'b1;
      stim_q.push_back(s);
    end
  endfunction

  // a sector whose deep decisions carry the pattern ending near a chosen bit
  function automatic void add_sector(int beats, bit servo_end, bit reader_loss);
    urn_glb_cfg_t glb;
    stim_t        s;
    int           length;
    int           sync_end;
    int           pos;
    int           flips;
    int           loss_beat;
    bit           bits      [$];

    glb              = '0;
    glb.enable       = 1'b1;
    glb.preamble_len = 12'($urandom_range(120));
    glb.sync_pattern = $urandom;
    glb.sync_len     = 6'($urandom_range(33));
    glb.sync_tol     = 5'($urandom_range(3));
    glb.sync_window  = 12'($urandom_range(80));
    glb.data_len     = 20'($urandom_range(400));

    // random decisions, then the pattern with a few errors
    for (int i = 0; i < beats * 8; i++) begin
      bits.push_back(1'($urandom));
    end
    length   = (glb.sync_len == 0) ? 1 : (glb.sync_len > 32) ? 32 : int'(glb.sync_len);
    sync_end = int'(glb.preamble_len) + $urandom_range(int'(glb.sync_window) + 10);
    flips    = $urandom_range(int'(glb.sync_tol) + 1);
    for (int b = 0; b < length; b++) begin
      if (sync_end - b >= 0 && sync_end - b < bits.size()) begin
        bits[sync_end-b] = glb.sync_pattern[b] ^ (b < flips && $urandom_range(1));
      end
    end

    loss_beat = reader_loss ? $urandom_range(beats - 1) : -1;
    pos       = 0;
    for (int i = 0; i < beats; i++) begin
      s = '{default: '0};
      s.comb.ctl.n = cnt_t'(($urandom_range(9) == 0) ? $urandom_range(8) : $urandom_range(8, 3));
      s.comb.ctl.mark.in_sector = 1'b1;
      s.comb.ctl.mark.sos = (i == 0);
      s.new_cfg = (i == 0);
      s.glb = glb;
      s.any_reader = (i != loss_beat);
      for (int lane = 0; lane < LANES; lane++) begin
        s.comb.sample[lane] = comb_sample_t'($urandom);
        s.comb.erase[lane]  = ($urandom_range(15) == 0);
        s.bits[lane]        = (lane < int'(s.comb.ctl.n)) ? bits[pos+lane] : 1'($urandom);
      end
      pos += int'(s.comb.ctl.n);
      stim_q.push_back(s);
    end

    // end marker
    s                         = '{default: '0};
    s.comb.ctl.n              = cnt_t'($urandom_range(8));
    s.comb.ctl.mark.eos       = 1'b1;
    s.comb.ctl.mark.eos_servo = servo_end;
    s.comb.ctl.mark.servo     = servo_end;
    s.any_reader              = 1'b1;
    stim_q.push_back(s);
  endfunction

  // ===========================================================================
  // Drive and check
  // ===========================================================================

  urn_deep_dec_t deep_line[LAT_PDET_DEEP];
  expect_t       pending_q[            $];
  int unsigned   cycle;

  // outputs are checked from the second edge in reset, when the reset has acted for certain
  logic was_reset;

  always @(posedge clk) begin
    stim_t   s;
    expect_t e;
    if (!rst_n) begin
      if (was_reset === 1'b1
          && (out_beat !== '0 || state !== SEQ_IDLE || sync_found !== 1'b0
              || sector_done !== 1'b0 || abort !== 1'b0 || servo !== 1'b0 || no_sync !== 1'b0))
      begin
        $error("cycle %0d: outputs not zero in reset", cycle);
        errors++;
      end
      was_reset  <= 1'b1;
      comb       <= '0;
      deep       <= '0;
      any_reader <= 1'b1;
      cycle      <= 0;
      for (int i = 0; i < LAT_PDET_DEEP; i++) begin
        deep_line[i] = '0;
      end
      pending_q.delete();
      m_open    = 0;
      m_search  = 0;
      m_data    = 0;
      m_pending = 0;
      m_state   = SEQ_IDLE;
    end else begin
      was_reset <= 1'b0;
      cycle     <= cycle + 1;

      // check the beat driven LAT_SEQ cycles ago
      if (pending_q.size() > LAT_SEQ) begin
        e = pending_q.pop_front();
        checked++;
        if (out_beat.n !== e.beat.n || out_beat.sos !== e.beat.sos
            || out_beat.close !== e.beat.close || out_beat.close_err !== e.beat.close_err
            || out_beat.data_start !== e.beat.data_start
            || (e.beat.data_start && out_beat.data_lane !== e.beat.data_lane)) begin
          $error(
            "cycle %0d: out n %0d sos %b start %b/%0d close %b/%b, expected n %0d sos %b start %b/%0d close %b/%b",
            cycle, out_beat.n, out_beat.sos, out_beat.data_start, out_beat.data_lane,
            out_beat.close, out_beat.close_err, e.beat.n, e.beat.sos, e.beat.data_start,
            e.beat.data_lane, e.beat.close, e.beat.close_err);
          errors++;
        end
        for (int lane = 0; lane < int'(e.beat.n); lane++) begin
          if (out_beat.sample[lane] !== e.beat.sample[lane]
              || out_beat.erase[lane] !== e.beat.erase[lane]) begin
            $error("cycle %0d: lane %0d sample %0d/%b, expected %0d/%b", cycle, lane,
                   out_beat.sample[lane], out_beat.erase[lane], e.beat.sample[lane],
                   e.beat.erase[lane]);
            errors++;
          end
        end
        if ({sync_found, sector_done, abort, servo, no_sync} !== e.events) begin
          $error("cycle %0d: events %b, expected %b", cycle, {sync_found, sector_done, abort,
                                                              servo, no_sync}, e.events);
          errors++;
        end
        if (state !== e.state) begin
          $error("cycle %0d: state %s, expected %s", cycle, state.name(), e.state.name());
          errors++;
        end
        count_sync += int'(e.events[4]);
        count_done += int'(e.events[3]);
        count_abort += int'(e.events[2]);
        count_servo += int'(e.events[1]);
        count_no_sync += int'(e.events[0]);
      end

      // next beat, its model result, and deep decisions behind it
      s            = '{default: '0};
      s.any_reader = 1'b1;
      if (stim_q.size() > 0) begin
        s = stim_q.pop_front();
      end
      if (s.new_cfg) begin
        cfg.glb <= s.glb;
      end
      comb       <= s.comb;
      any_reader <= s.any_reader;
      pending_q.push_back(model_beat(s));

      deep <= deep_line[LAT_PDET_DEEP-1];
      for (int i = LAT_PDET_DEEP - 1; i > 0; i--) begin
        deep_line[i] = deep_line[i-1];
      end
      deep_line[0].ctl   = s.comb.ctl;
      deep_line[0].erase = s.comb.erase;
      deep_line[0].bits  = s.bits;
    end
  end

  initial begin
    int beats;
    int gap;
    errors        = 0;
    checked       = 0;
    count_sync    = 0;
    count_done    = 0;
    count_abort   = 0;
    count_servo   = 0;
    count_no_sync = 0;
    m_open        = 0;
    m_state       = SEQ_IDLE;
    cfg           = '0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    add_gap(5);
    // sector starts at least PIPE_CLEAR beats apart, as the input stage keeps them
    for (int i = 0; i < 400; i++) begin
      beats = $urandom_range(100, 2);
      add_sector(beats, $urandom_range(4) == 0, $urandom_range(9) == 0);
      gap = $urandom_range(12);
      if (beats + 1 + gap < PIPE_CLEAR) begin
        gap = PIPE_CLEAR - beats - 1;
      end
      add_gap(gap);
    end
    add_gap(LAT_SEQ + 4);

    // two resets in mid-traffic, a beat in the first cycle after each
    repeat (2) begin
      repeat ($urandom_range(9000, 3000)) @(posedge clk);
      #0.3 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #0.3 rst_n = 1'b1;
    end
    while (stim_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (LAT_SEQ + 4) @(posedge clk);

    $display("tb_seq: %0d beats, %0d sync, %0d done, %0d abort, %0d servo, %0d no sync", checked,
             count_sync, count_done, count_abort, count_servo, count_no_sync);
    if (count_sync == 0 || count_done == 0 || count_abort == 0 || count_servo == 0
        || count_no_sync == 0) begin
      $error("an outcome was never reached");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_seq");
    end else begin
      $display("FAIL tb_seq: %0d errors", errors);
      $fatal(1, "tb_seq failed");
    end
    $finish;
  end

endmodule
