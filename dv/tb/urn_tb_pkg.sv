// =============================================================================
// urn_tb_pkg.sv
// Testbench components: APB master, ADC, drive controller, sink, scoreboard
// =============================================================================

package urn_tb_pkg;

  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;

  localparam int MaxReaders = 3;
  localparam int Lanes      = 8;
  localparam int MaxErrors  = 20;
  localparam int NoLoadBit  = 24;  // STICKY and INT_STATUS
  localparam int SlipBit    = 25;

  // cycles from a read-gate edge on the ports to the model's sequencer state
  // of the beat it marks
  localparam int FallToSeq = int'(urn_tdmr_pkg::LAT_IN + urn_tdmr_pkg::LAT_FE +
                                  urn_tdmr_pkg::LAT_SKEW + urn_tdmr_pkg::LAT_INTERP +
                                  urn_tdmr_pkg::LAT_COMB + urn_tdmr_pkg::LAT_SEQ) - 2;

  // ===========================================================================
  // Error log shared by every component
  // ===========================================================================

  class urn_log;
    string test_name;
    int    seed;
    int    errors;
    int    cycle;
    int    print_max = MaxErrors;

    // the first print_max are printed, and every summary error
    function void error(string msg, bit summary = 1'b0);
      errors++;
      if (errors <= print_max || summary) begin
        $error("[%0d] %s seed %0d: %s", cycle, test_name, seed, msg);
      end
    endfunction

    function void info(string msg);
      $display("[%0d] %s: %s", cycle, test_name, msg);
    endfunction
  endclass

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  class urn_apb_req;
    int          op;
    logic [11:0] addr;
    logic [31:0] data;
    logic [ 3:0] strb;
    int          expect_err;  // 1 error expected, 0 none, -1 either
    bit          done;
    bit          err;
    bit          dropped;
    logic [31:0] rdata;
    bit          model_taken;  // the model's read or decode of the decode cycle
    bit          model_err;
    logic [31:0] model_rdata;
  endclass

  class urn_apb_master;
    typedef enum int {
      ApbIdle,
      ApbSetup,
      ApbAccess
    } apb_state_e;

    urn_log            log;
    chandle            model;
    apb_state_e        state;
    urn_apb_req        req_q[$];
    urn_apb_req        cur;
    int                completed;
    bit                check_reads;  // read data and error against the model
    int                reads_checked;
    int                read_mismatch[int];  // reads that differ, by address

    // driven
    logic              psel;
    logic              penable;
    logic              pwrite;
    logic       [11:0] paddr;
    logic       [31:0] pwdata;
    logic       [ 3:0] pstrb;
    logic       [ 2:0] pprot;

    function new(urn_log log);
      this.log = log;
      state    = ApbIdle;
      check_reads = 1'b1;
      psel     = 1'b0;
      penable  = 1'b0;
      pwrite   = 1'b0;
      paddr    = '0;
      pwdata   = '0;
      pstrb    = '0;
      pprot    = '0;
    endfunction

    function urn_apb_req push(int op, int addr, int data, int strb, int expect_err);
      urn_apb_req req = new();
      req.op         = op;
      req.addr       = addr[11:0];
      req.data       = data;
      req.strb       = strb[3:0];
      req.expect_err = expect_err;
      req_q.push_back(req);
      return req;
    endfunction

    // moves the programming queue of urn_prog.c into the request queue
    function urn_apb_req push_prog();
      int op, addr, data, strb, expect_err;
      urn_apb_req last = null;
      while (urn_prog_next(
          op, addr, data, strb, expect_err
      ) != 0) begin
        last = push(op, addr, data, strb, expect_err);
      end
      return last;
    endfunction

    function bit busy();
      return state != ApbIdle || req_q.size() != 0;
    endfunction

    // reset: a transfer in flight is dropped
    function void reset();
      if (cur != null) begin
        cur.done    = 1'b1;
        cur.dropped = 1'b1;
        cur         = null;
      end
      state   = ApbIdle;
      psel    = 1'b0;
      penable = 1'b0;
    endfunction

    // completion at this edge; returns 1 when a write completed without error
    function bit edge_sample(logic pready, logic [31:0] prdata, logic pslverr);
      bit wrote = 1'b0;
      if (state == ApbAccess && pready === 1'b1) begin
        cur.done  = 1'b1;
        cur.err   = (pslverr === 1'b1);
        cur.rdata = prdata;
        if (pslverr !== 1'b0 && pslverr !== 1'b1) begin
          log.error($sformatf("APB pslverr unknown at address 0x%03h", cur.addr));
        end else if (cur.expect_err >= 0 && cur.err != cur.expect_err[0]) begin
          log.error($sformatf(
                    "APB %s 0x%03h: pslverr %0b, expected %0d",
                    cur.op == PROG_WRITE ? "write" : "read",
                    cur.addr,
                    cur.err,
                    cur.expect_err
                    ));
        end
        if (cur.op == PROG_WRITE && !cur.err) begin
          urn_model_apb_write(model, {20'd0, cur.addr}, cur.data, {28'd0, cur.strb});
          wrote = 1'b1;
        end
        if (cur.op == PROG_READ && cur.model_taken && check_reads) begin
          reads_checked++;
          if (cur.err != cur.model_err || (!cur.err && cur.rdata !== cur.model_rdata)) begin
            read_mismatch[int'(cur.addr)] = read_mismatch.exists(int'(cur.addr)) ?
                read_mismatch[int'(cur.addr)] + 1 : 1;
            // the first two of every address are printed
            log.error($sformatf(
                      "APB read 0x%03h: %08h pslverr %0b, the model %08h pslverr %0b",
                      cur.addr,
                      cur.rdata,
                      cur.err,
                      cur.model_rdata,
                      cur.model_err
                      ), read_mismatch[int'(cur.addr)] <= 2);
          end
        end
        completed++;
        cur   = null;
        state = ApbIdle;
      end
      return wrote;
    endfunction

    // After the model's cycle call of the decode cycle, the first access cycle:
    // the model's read, or the decode of a write that may start a commit burst.
    // Every access has a wait state, so none completes on its decode cycle.
    function void model_read();
      int data;
      if (cur != null && !cur.model_taken && state == ApbAccess) begin
        if (cur.op == PROG_READ) begin
          cur.model_err   = urn_model_apb_read(model, {20'd0, cur.addr}, data) != 0;
          cur.model_rdata = data;
        end else begin
          urn_model_apb_decode(model, {20'd0, cur.addr}, cur.data, {28'd0, cur.strb});
        end
        cur.model_taken = 1'b1;
      end
    endfunction

    // values for the next cycle
    function void edge_drive();
      case (state)
        ApbIdle: begin
          if (req_q.size() != 0) begin
            cur     = req_q.pop_front();
            state   = ApbSetup;
            psel    = 1'b1;
            penable = 1'b0;
            pwrite  = (cur.op == PROG_WRITE);
            paddr   = cur.addr;
            pwdata  = cur.op == PROG_WRITE ? cur.data : 32'(0);
            pstrb   = cur.op == PROG_WRITE ? cur.strb : 4'h0;
            // the block ignores the protection type, so every value is used
            pprot   = 3'($urandom_range(7));
          end else begin
            psel    = 1'b0;
            penable = 1'b0;
          end
        end
        ApbSetup: begin
          state   = ApbAccess;
          penable = 1'b1;
        end
        default: begin
        end
      endcase
    endfunction
  endclass

  // ===========================================================================
  // ADC and head: samples from the readback generator
  // ===========================================================================

  class urn_head;
    chandle      gen;
    int          num_readers;
    int          valid_low_mask;        // readers forced to valid low
    logic [47:0] sample[MaxReaders];
    logic        valid[MaxReaders];
    logic        overload[MaxReaders];
    longint      beat;

    function new(int num_readers);
      this.num_readers = num_readers;
      beat             = -1;
      for (int r = 0; r < MaxReaders; r++) begin
        sample[r]   = '0;
        valid[r]    = 1'b0;
        overload[r] = 1'b0;
      end
    endfunction

    function void step();
      if (gen == null) begin
        return;
      end
      urn_gen_step(gen);
      beat = urn_gen_beat(gen);
      for (int r = 0; r < MaxReaders; r++) begin
        sample[r]   = r < num_readers ? urn_gen_sample(gen, r) : 48'd0;
        valid[r]    = r < num_readers && urn_gen_valid(gen, r) != 0 && !valid_low_mask[r];
        overload[r] = r < num_readers && urn_gen_overload(gen, r) != 0;
      end
    endfunction
  endclass

  // ===========================================================================
  // Drive controller: read gate, servo gate and zone index
  // ===========================================================================

  class urn_drive_ctl;
    bit         follow_gen;      // read gate from the generator's sector plan
    logic       manual_gate;
    int         drop_beat[$];    // read gate low from here to the end of the sector
    int         pulse_beat[$];   // read gate high on this beat alone
    int         cut_from[$];     // read gate low over these beats, then as planned
    int         cut_to[$];
    int         servo_from[$];
    int         servo_to[$];
    logic [4:0] zone;
    int         zone_at_rise;    // zone index to use on a rise beat, -1 none
    int         zone_rise_hits;
    bit         dropped;

    logic       rd_gate;
    logic       servo_gate;
    logic [4:0] zone_o;

    function new();
      follow_gen   = 1'b1;
      manual_gate  = 1'b0;
      zone         = '0;
      zone_at_rise = -1;
      rd_gate      = 1'b0;
      servo_gate   = 1'b0;
      zone_o       = '0;
    endfunction

    function void step(chandle gen, longint beat);
      logic gate = follow_gen && gen != null ? urn_gen_gate(gen) != 0 : manual_gate;
      logic rise;

      // a drop holds the gate low until the generator's gate falls
      if (!gate) begin
        dropped = 1'b0;
      end
      foreach (drop_beat[i]) begin
        if (beat == drop_beat[i]) begin
          dropped = 1'b1;
        end
      end
      if (dropped) begin
        gate = 1'b0;
      end
      foreach (pulse_beat[i]) begin
        if (beat == pulse_beat[i]) begin
          gate = 1'b1;
        end
      end
      foreach (cut_from[i]) begin
        if (beat >= cut_from[i] && beat < cut_to[i]) begin
          gate = 1'b0;
        end
      end

      servo_gate = 1'b0;
      foreach (servo_from[i]) begin
        if (beat >= servo_from[i] && beat < servo_to[i]) begin
          servo_gate = 1'b1;
        end
      end
      rise    = gate && !rd_gate;
      rd_gate = gate;
      zone_o  = (rise && zone_at_rise >= 0) ? 5'(zone_at_rise) : zone;
      if (rise && zone_at_rise >= 0) begin
        zone_rise_hits++;
      end
    endfunction
  endclass

  // ===========================================================================
  // AXI4-Stream sink
  // ===========================================================================

  class urn_axis_sink;
    typedef enum int {
      ReadyAlways,
      ReadyStalls,
      ReadyRandom,
      ReadyLow
    } ready_mode_e;

    ready_mode_e mode;
    int          stall_len;  // isolated stalls: length and spacing
    int          stall_gap;
    int          ready_pct;  // random: percentage of cycles ready
    int          count;
    logic        tready;

    function new();
      mode      = ReadyAlways;
      stall_len = 64;
      stall_gap = 2000;
      ready_pct = 100;
      tready    = 1'b1;
    endfunction

    function void step();
      count++;
      case (mode)
        ReadyAlways: tready = 1'b1;
        ReadyLow:    tready = 1'b0;
        ReadyStalls: tready = (count % (stall_len + stall_gap)) >= stall_len;
        default:     tready = ($urandom_range(99) < ready_pct);
      endcase
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard: every accepted beat against the model, in order
  // ===========================================================================

  typedef struct {
    logic [63:0] tdata;
    logic [7:0]  tkeep;
    logic [2:0]  tuser;
    logic        tlast;
    int          cycle;
  } urn_beat_t;

  // one sector as seen on the stream
  typedef struct {
    int first_sample;   // index of the sector's first sample in the sample store
    int first_beat;     // index of its first beat in the beat store
    int data_first;     // index of its first data sample, -1 before sync
    int first_cycle;
    int last_cycle;
    int beats;
    int samples;
    int data_samples;
    bit sync_found;
    bit erasure;
    bit closed;
    bit close_erasure;
  } urn_sector_rec_t;

  class urn_scoreboard;
    urn_log          log;
    chandle          model;
    urn_beat_t       dut_q[$];
    int              compared;
    int              mismatches;
    int              beats;
    int              samples;
    int              flushed;
    urn_sector_rec_t sectors[$];
    byte             sample_q[$];  // every accepted sample in order
    urn_beat_t       beat_q[$];  // every accepted beat in order
    bit              in_sector;
    bit              in_data;
    int              max_lag;
    bit              trace;
    bit              judge_model;  // sectors judged on the model's stream
    urn_beat_t       exp_log[$];  // every model beat, in order
    int              exp_sector_first[$];  // index in exp_log of each sector start
    int              exp_cycle_q[$];  // cycle on which each pending model beat appeared

    function new(urn_log log);
      this.log = log;
      max_lag  = 64;
      trace    = $test$plusargs("URN_TRACE");
      // +URN_JUDGE_MODEL runs the sector checks on the model's beats, to try a
      // test on a model ahead of the block; the block is still compared
      judge_model = $test$plusargs("URN_JUDGE_MODEL");
      if (judge_model) begin
        log.print_max = 1 << 30;
      end
    endfunction

    function string beat_str(logic [63:0] tdata, logic [7:0] tkeep, logic [2:0] tuser, logic tlast);
      return $sformatf("tdata %016h tkeep %02h tuser %03b tlast %0b", tdata, tkeep, tuser, tlast);
    endfunction

    function void push(urn_beat_t beat);
      if (!judge_model) begin
        record(beat);
      end
      dut_q.push_back(beat);
      match();
    endfunction

    // the sector records and the sample store
    function void record(urn_beat_t beat);
      urn_sector_rec_t rec;
      int              n = $countones(beat.tkeep);
      if (trace) begin
        $display("BEAT %0d %0d %s", beats, beat.cycle, beat_str(beat.tdata, beat.tkeep, beat.tuser,
                                                                beat.tlast));
      end
      beats++;
      samples += n;
      if (beat.tuser[0]) begin
        if (in_sector) begin
          log.error($sformatf("sector start at stream beat %0d before tlast", beats));
        end
        rec              = '{first_cycle: beat.cycle, default: 0};
        rec.first_sample = sample_q.size();
        rec.first_beat   = beat_q.size();
        rec.data_first   = -1;
        sectors.push_back(rec);
        in_sector = 1'b1;
        in_data   = 1'b0;
      end
      if (sectors.size() == 0 || !in_sector) begin
        log.error(
            $sformatf(
            "beat outside a sector: %s", beat_str(beat.tdata, beat.tkeep, beat.tuser, beat.tlast)));
      end else begin
        rec = sectors[$];
        rec.beats++;
        rec.samples += n;
        if (beat.tuser[1]) begin
          rec.sync_found = 1'b1;
          rec.data_first = sample_q.size();
          in_data        = 1'b1;
        end
        if (in_data) begin
          rec.data_samples += n;
        end
        if (beat.tuser[2]) begin
          rec.erasure = 1'b1;
        end
        if (beat.tlast) begin
          rec.closed        = 1'b1;
          rec.close_erasure = beat.tuser[2];
          rec.last_cycle    = beat.cycle;
          in_sector         = 1'b0;
          in_data           = 1'b0;
        end
        sectors[$] = rec;
      end
      for (int lane = 0; lane < n; lane++) begin
        sample_q.push_back(beat.tdata[8*lane+:8]);
      end
      beat_q.push_back(beat);
    endfunction

    // every model beat popped, in order, for measurements on the model's stream
    function int pop_model(output longint tdata, output int tkeep, output int tuser,
                           output int tlast);
      urn_beat_t exp;
      if (urn_model_out(model, tdata, tkeep, tuser, tlast) == 0) begin
        return 0;
      end
      exp.tdata = tdata;
      exp.tkeep = tkeep[7:0];
      exp.tuser = tuser[2:0];
      exp.tlast = tlast[0];
      exp.cycle = exp_cycle_q.size() != 0 ? exp_cycle_q.pop_front() : -1;
      if (exp.tuser[0]) begin
        exp_sector_first.push_back(exp_log.size());
      end
      exp_log.push_back(exp);
      if (judge_model) begin
        record(exp);
      end
      return 1;
    endfunction

    // pairs DUT beats with the model's beats in order
    function void match();
      longint tdata;
      int tkeep, tuser, tlast;
      while (dut_q.size() != 0) begin
        urn_beat_t got;
        if (pop_model(tdata, tkeep, tuser, tlast) == 0) begin
          break;
        end
        got = dut_q.pop_front();
        compared++;
        if (got.tdata !== tdata || got.tkeep !== tkeep[7:0] || got.tuser !== tuser[2:0] ||
            got.tlast !== tlast[0]) begin
          mismatches++;
          // A run judged on the model prints two, so that the messages of
          // the sector checks stay among the first errors of the log.
          if (judge_model && mismatches > 2) begin
            log.errors++;
            continue;
          end
          log.error($sformatf(
                    "stream beat %0d: expected %s, got %s",
                    compared,
                    beat_str(
                        tdata, tkeep[7:0], tuser[2:0], tlast[0]
                    ),
                    beat_str(
                        got.tdata, got.tkeep, got.tuser, got.tlast
                    )
                    ));
        end
      end
      if (dut_q.size() > max_lag) begin
        log.error($sformatf("%0d stream beats with no expected beat from the model", dut_q.size()),
                  1'b1);
        dut_q.delete();
      end
    endfunction

    // after a reset, beats the model still held are gone from both sides
    function void flush();
      longint tdata;
      int tkeep, tuser, tlast;
      while (pop_model(tdata, tkeep, tuser, tlast) != 0) begin
        flushed++;
      end
      dut_q.delete();
      in_sector = 1'b0;
      in_data   = 1'b0;
    endfunction

    function void final_check();
      longint tdata;
      int tkeep, tuser, tlast;
      int missing = 0;
      match();
      if (dut_q.size() != 0) begin
        log.error($sformatf("%0d stream beats never expected by the model", dut_q.size()), 1'b1);
      end
      while (pop_model(tdata, tkeep, tuser, tlast) != 0) begin
        missing++;
        if (missing == 1) begin
          log.error(
              $sformatf(
              "expected beat never sent: %s", beat_str(tdata, tkeep[7:0], tuser[2:0], tlast[0])));
        end
      end
      if (missing != 0) begin
        log.error($sformatf("%0d expected beats never sent", missing), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // Environment: one call per clock edge from the top
  // ===========================================================================

  class urn_env;
    urn_log               log;
    int                   num_readers;
    chandle               model;
    chandle               gen;
    urn_apb_master        apb;
    urn_head              head;
    urn_drive_ctl         ctl;
    urn_axis_sink         sink;
    urn_scoreboard        sb;
    event                 tick;

    int                   cycle;
    int                   progress_cycle;
    int                   watchdog;
    int                   gen_cycle0;  // cycle on which generator beat 0 was driven
    chandle               gen_seen[$];  // every generator driven, with its beat-0 cycle
    int                   gen_seen_cycle0[$];
    logic                 rst_n;
    logic                 rst_n_next;
    bit                   rst_async;  // reset edges placed between clock edges
    realtime              rst_skew;  // time after the clock edge
    logic                 rst_seen;
    int                   rst_low_cycles;

    // inputs driven for the next edge
    logic          [47:0] rdr_sample[MaxReaders];
    logic                 rdr_valid[MaxReaders];
    logic                 rdr_overload[MaxReaders];
    logic                 rd_gate;
    logic                 servo_gate;
    logic          [ 4:0] zone;
    logic                 tready;
    bit                   traffic;

    // outputs sampled at the edge
    logic                 pready;
    logic          [31:0] prdata;
    logic                 pslverr;
    logic                 tvalid;
    logic          [63:0] tdata;
    logic          [ 7:0] tkeep;
    logic          [ 2:0] tuser;
    logic                 tlast;
    logic                 irq;
    logic                 irq_last;

    // APB select and enable on the ports this cycle
    logic                 psel_now;
    logic                 penable_now;

    // cover counts by name, and pending looks at the sequencer state
    int                   cover_count[string];
    int                   fall_check[$];
    int                   ready_low_run;
    int                   reset_end_cycle;
    longint               fifo_max;

    // measurements
    longint               sectors_model;
    int                   sos_cycle[$];
    int                   rise_cycle[$];
    logic                 rd_gate_last;
    int                   first_out_cycle[$];
    int                   latency_max;
    bit                   drain_busy;
    longint               nco_at[int];  // model's NCO instant count by cycle
    longint               phase_at[int];  // model's NCO phase and period by cycle
    longint               period_at[int];
    longint               pending_seen;  // model beats not yet popped after the last edge
    longint               seq_at_reset;  // model's sequencer state before its reset call
    bit                   no_load_last;
    int                   no_load_cycle[$];  // rises of the model's STICKY.NO_LOAD
    int                   no_load_sos[$];  // index of the model's sector start before it
    longint               slip_seen;  // slip check's sector count at its last raise
    int                   slip_sector[$];  // sectors in which the model raised SLIP
    int                   slip_cycle[$];
    bit                   ref_trace;  // +URN_REF_TRACE prints every refinement step

    function new(string test_name, int seed, int num_readers);
      log              = new();
      log.test_name    = test_name;
      log.seed         = seed;
      this.num_readers = num_readers;
      model            = urn_model_create(num_readers);
      apb              = new(log);
      apb.model        = model;
      head             = new(num_readers);
      ctl              = new();
      sink             = new();
      sb               = new(log);
      sb.model         = model;
      watchdog         = 20000;
      ref_trace        = $test$plusargs("URN_REF_TRACE");
      rst_n            = 1'b0;
      rst_n_next       = 1'b0;
      tready           = 1'b1;
      for (int r = 0; r < MaxReaders; r++) begin
        rdr_sample[r]   = '0;
        rdr_valid[r]    = 1'b0;
        rdr_overload[r] = 1'b0;
      end
      rd_gate    = 1'b0;
      servo_gate = 1'b0;
      zone       = '0;
    endfunction

    // seed 1 keeps the generator seeds that the tests name
    function void new_generator(int seed);
      gen       = urn_gen_create(num_readers, seed + 7919 * (log.seed - 1));
      head.gen  = gen;
      // the next edge drives beat 0 of the new generator and notes its cycle
      head.beat = -1;
    endfunction

    // beat-0 cycle of a generator, -1 if it was never driven
    function int cycle0_of(chandle g);
      foreach (gen_seen[i]) begin
        if (gen_seen[i] == g) begin
          return gen_seen_cycle0[i];
        end
      end
      return -1;
    endfunction

    function void progress();
      progress_cycle = cycle;
    endfunction

    // one rising edge: inputs on the ports now are the ones driven last time
    function void edge_step();
      int     valid_mask = 0;
      int     overload_mask = 0;
      longint count;
      longint slip;
      cycle++;
      log.cycle = cycle;

      // model, with the sequencer state that the reset meets
      if (rst_n !== 1'b1) begin
        seq_at_reset = urn_model_probe(model, PROBE_SEQ_STATE);
        urn_model_reset(model);
        apb.reset();
        slip_seen = 0;
        if (rst_seen) begin
          sb.flush();
        end
        sb.exp_cycle_q.delete();
        pending_seen = urn_model_probe(model, PROBE_PENDING);
        rst_low_cycles++;
      end else begin
        int done_before = apb.completed;
        void'(apb.edge_sample(pready, prdata, pslverr));
        if (apb.completed != done_before) begin
          progress();
        end
        irq_check();
        for (int r = 0; r < num_readers; r++) begin
          valid_mask |= int'(rdr_valid[r]) << r;
          overload_mask |= int'(rdr_overload[r]) << r;
        end
        urn_model_cycle(model, longint'(rdr_sample[0]), longint'(rdr_sample[1]),
                        longint'(rdr_sample[2]), valid_mask, overload_mask, int'(rd_gate),
                        int'(servo_gate), int'(zone), int'(tready));
        apb.model_read();

        // model beats that appeared on this edge
        count = urn_model_probe(model, PROBE_PENDING);
        for (longint k = pending_seen; k < count; k++) begin
          sb.exp_cycle_q.push_back(cycle);
        end

        // stream handshake
        if (tvalid === 1'bx || tvalid === 1'bz) begin
          log.error("m_axis_tvalid_o unknown out of reset");
        end else if (tvalid && tready) begin
          urn_beat_t beat;
          beat.tdata = tdata;
          beat.tkeep = tkeep;
          beat.tuser = tuser;
          beat.tlast = tlast;
          beat.cycle = cycle;
          if (tuser[0] === 1'b1) begin
            first_out_cycle.push_back(cycle);
          end
          sb.push(beat);
          progress();
        end else begin
          sb.match();
        end

        // read-gate rises as the ports see them
        if (rd_gate === 1'b1 && rd_gate_last !== 1'b1) begin
          rise_cycle.push_back(cycle);
        end

        pending_seen = urn_model_probe(model, PROBE_PENDING);
        if (ref_trace) begin
          longint v = urn_model_probe(model, PROBE_REFINE);
          if (v[21]) begin
            $display("REFSTEP cycle %0d sector %0d late %0d probe %06h dT %0d dphi %0d period %0d",
                     cycle, sectors_model, v & 32'h1f, v, urn_model_probe(model, PROBE_REF_PERIOD),
                     urn_model_probe(model, PROBE_REF_PHASE), urn_model_probe(model, PROBE_PERIOD));
          end
        end
        if (traffic) begin
          nco_at[cycle]    = urn_model_probe(model, PROBE_NCO_INSTANTS);
          phase_at[cycle]  = urn_model_probe(model, PROBE_PHASE);
          period_at[cycle] = urn_model_probe(model, PROBE_PERIOD);
        end


        // sector starts as the model issues them
        count = urn_model_probe(model, PROBE_SECTORS);
        // the count restarts from zero after a reset
        if (count > sectors_model) begin
          sos_cycle.push_back(cycle);
          progress();
        end
        sectors_model = count;

        // NO_LOAD as the model's STICKY shows it
        if (((urn_model_probe(model, PROBE_STATUS) >> NoLoadBit) & 1) != 0) begin
          if (!no_load_last) begin
            no_load_cycle.push_back(cycle);
            no_load_sos.push_back(sos_cycle.size() - 1);
          end
          no_load_last = 1'b1;
        end else begin
          no_load_last = 1'b0;
        end

        // SLIP as the model's slip check raises it. The check counts its own
        // sector starts, which trail the input stage's by the pipeline.
        slip = urn_model_probe(model, PROBE_SLIP);
        if (slip[0] && (slip >> 1) != slip_seen) begin
          slip_seen = slip >> 1;
          slip_sector.push_back(sos_cycle.size() - 1 - int'(sectors_model - (slip >> 1)));
          slip_cycle.push_back(cycle);
        end
      end
      cover_step();
      rst_seen     = 1'b1;
      rd_gate_last = rd_gate;

      // watchdog
      if (cycle - progress_cycle > watchdog) begin
        log.error($sformatf("no progress for %0d cycles", watchdog));
        progress_cycle = cycle;
      end

      // next inputs
      apb.edge_drive();
      psel_now    = apb.psel;
      penable_now = apb.penable;
      if (traffic) begin
        if (gen != null && head.beat < 0) begin
          gen_cycle0 = cycle + 1;
          gen_seen.push_back(gen);
          gen_seen_cycle0.push_back(gen_cycle0);
        end
        head.step();
        ctl.step(gen, head.beat);
        sink.step();
      end
      for (int r = 0; r < MaxReaders; r++) begin
        rdr_sample[r]   = head.sample[r];
        rdr_valid[r]    = head.valid[r];
        rdr_overload[r] = head.overload[r];
      end
      rd_gate    = ctl.rd_gate;
      servo_gate = ctl.servo_gate;
      zone       = ctl.zone_o;
      tready     = traffic ? sink.tready : 1'b1;
    endfunction

    // interrupt against the model's register of the same cycle
    function void irq_check();
      logic expected;
      expected = 1'(urn_model_probe(model, PROBE_IRQ));
      if (irq !== expected) begin
        log.error($sformatf("irq_o %b, model %b", irq, expected));
      end
      if (irq === 1'b1 && irq_last !== 1'b1) begin
        cover_hit("irq_rise");
      end
      if (irq === 1'b0 && irq_last === 1'b1) begin
        cover_hit("irq_fall");
      end
      irq_last = irq;
    endfunction

    function void cover_hit(string name);
      if (cover_count.exists(name)) begin
        cover_count[name]++;
      end else begin
        cover_count[name] = 1;
      end
    endfunction

    function void cover_report();
      if (ctl.zone_rise_hits != 0) begin
        cover_count["zone_change_on_rise"] = ctl.zone_rise_hits;
      end
      foreach (cover_count[name]) begin
        $display("COVER %s %0d", name, cover_count[name]);
      end
      $display("COVER fifo_level_max %0d", fifo_max);
    endfunction

    // a cover point that a test is built to reach and never reached fails it
    function void cover_require(string names[$]);
      foreach (names[i]) begin
        if (!cover_count.exists(names[i]) || cover_count[names[i]] == 0) begin
          log.error($sformatf("cover point %s never reached", names[i]), 1'b1);
        end
      end
    endfunction

    // cover points seen on the ports and in the model, once per edge
    function void cover_step();
      longint level;
      if (rst_n !== 1'b1) begin
        if (traffic && seq_at_reset != 0) begin
          cover_hit("reset_in_sector");
        end
        reset_end_cycle = -1;
        return;
      end
      if (reset_end_cycle < 0) begin
        reset_end_cycle = cycle;
      end

      // read-gate falls: the model's sequencer state when the fall reaches it
      if (rd_gate !== 1'b1 && rd_gate_last === 1'b1) begin
        fall_check.push_back(cycle + FallToSeq);
      end
      if (fall_check.size() != 0 && fall_check[0] == cycle) begin
        void'(fall_check.pop_front());
        cover_hit($sformatf("gate_fall_in_state_%0d", urn_model_probe(model, PROBE_SEQ_STATE)));
      end
      if (rd_gate === 1'b1 && rd_gate_last !== 1'b1 && cycle - reset_end_cycle <= 3) begin
        cover_hit("gate_rise_after_reset");
      end
      if (rd_gate === 1'b1 && servo_gate === 1'b1) begin
        cover_hit("servo_in_sector_cycles");
      end

      // stalls and FIFO level
      if (tvalid === 1'b1 && tready !== 1'b1) begin
        ready_low_run++;
      end else begin
        if (ready_low_run >= 64) begin
          cover_hit("stall_64_beats");
        end
        ready_low_run = 0;
      end
      level = urn_model_probe(model, PROBE_FIFO_LEVEL);
      if (level > fifo_max) begin
        fifo_max = level;
      end

      // stream beats
      if (tvalid === 1'b1 && tready === 1'b1) begin
        if (tuser[1] === 1'b1) begin
          cover_hit("sync_found");
        end
        if (tlast === 1'b1) begin
          cover_hit(tuser[2] === 1'b1 ? "close_with_erasure" : "close_clean");
        end
        if (tlast === 1'b1 && tkeep == 8'h00) begin
          cover_hit(tuser[0] === 1'b1 ? "lost_sector_marker" : "close_empty_beat");
        end
        if (tuser[2] === 1'b1 && tlast !== 1'b1) begin
          cover_hit("erased_beat");
        end
      end

      // APB
      if (psel_now && penable_now && pready === 1'b1) begin
        cover_hit(pslverr === 1'b1 ? "apb_error" : "apb_done");
      end
      if (psel_now && penable_now && pready === 1'b0) begin
        cover_hit("apb_wait_cycles");
      end
    endfunction

    // ADC-to-output latency of every sector start, port to port
    function int latency_report();
      int n = sos_cycle.size() < first_out_cycle.size() ? sos_cycle.size() : first_out_cycle.size();
      latency_max = 0;
      for (int i = 0; i < n; i++) begin
        int lat = first_out_cycle[i] - sos_cycle[i];
        if (lat > latency_max) begin
          latency_max = lat;
        end
      end
      return n;
    endfunction
  endclass

endpackage
