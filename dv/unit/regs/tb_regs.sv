// =============================================================================
// tb_regs.sv
// Register block and zone table testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_regs;
  import urn_tdmr_pkg::*;

  import "DPI-C" function int urn_hdr(input string name);

  localparam int unsigned NumReaders = 3;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                          clk;
  logic                                          rst_n;
  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic            [11:0]                        paddr;
  logic            [31:0]                        pwdata;
  logic            [3:0]                         pstrb;
  logic            [2:0]                         pprot;
  logic            [31:0]                        prdata;
  logic                                          pready;
  logic                                          pslverr;
  logic            [ZONE_W-1:0]                  zone;
  logic                                          rd_gate;
  logic                                          start;
  logic                                          sos;
  urn_event_t                                    events;
  urn_seq_state_e                                seq_state;
  urn_mon_result_t                               mon;
  coef_t           [NumReaders-1:0][FIR_TAPS-1:0] coef;
  tap_t            [TARGET_TAPS-1:0]             target;
  urn_sector_cfg_t                               sector_cfg;
  logic                                          enable;
  logic                                          zone_ready;
  logic            [NumReaders-1:0]              reader_mask;
  coef_t           [NumReaders-1:0][FIR_TAPS-1:0] preset_coef;
  logic                                          irq;
  logic                                          target_two;
  ofs_t            [NumReaders-1:0]              ofs;
  logic                                          zone_valid;
  urn_cap_ctl_t                                  cap_ctl;
  urn_cap_status_t                               cap_status;
  logic            [CAP_W-1:0]                   cap_rdata;

  urn_regs #(
    .NUM_READERS (NumReaders)
  ) urn_regs (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .psel_i        (psel && !target_two),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .paddr_i       (paddr),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (pprot),
    .prdata_o      (prdata),
    .pready_o      (pready),
    .pslverr_o     (pslverr),
    .zone_i        (zone),
    .rd_gate_i     (rd_gate),
    .start_i       (start),
    .sos_i         (sos),
    .events_i      (events),
    .seq_state_i   (seq_state),
    .mon_i         (mon_result),
    .coef_i        (coef),
    .target_i      (target),
    .ofs_i         (ofs),
    .home_i        ('0),
    .track_anchor_i ('0),
    .cap_status_i  (cap_status),
    .cap_rdata_i   (cap_rdata),
    .cap_ctl_o     (cap_ctl),
    .sector_cfg_o  (sector_cfg),
    .enable_o      (enable),
    .zone_ready_o  (zone_ready),
    .zone_valid_o  (zone_valid),
    .reader_mask_o (reader_mask),
    .preset_coef_o (preset_coef),
    .irq_o         (irq)
  );

  // two-reader build on the same bus, selected by its own psel
  logic                                   psel_two;
  logic            [31:0]                 prdata_two;
  logic                                   pready_two;
  logic                                   pslverr_two;
  urn_sector_cfg_t                        sector_cfg_two;
  logic                                   enable_two;
  logic                                   zone_ready_two;
  logic            [1:0]                  reader_mask_two;
  coef_t           [1:0][FIR_TAPS-1:0]    preset_coef_two;
  logic                                   irq_two;
  logic                                   zone_valid_two;
  urn_cap_ctl_t                           cap_ctl_two;
  logic            [31:0]                 bus_rdata;
  logic                                   bus_ready;
  logic                                   bus_err;

  assign psel_two  = psel && target_two;
  assign bus_rdata = target_two ? prdata_two : prdata;
  assign bus_ready = target_two ? pready_two : pready;
  assign bus_err   = target_two ? pslverr_two : pslverr;

  urn_regs #(
    .NUM_READERS (2)
  ) u_regs_two (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .psel_i        (psel_two),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .paddr_i       (paddr),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (pprot),
    .prdata_o      (prdata_two),
    .pready_o      (pready_two),
    .pslverr_o     (pslverr_two),
    .zone_i        (zone),
    .rd_gate_i     (rd_gate),
    .start_i       (1'b0),
    .sos_i         (1'b0),
    .events_i      (events),
    .seq_state_i   (seq_state),
    .mon_i         (mon),
    .coef_i        (coef[1:0]),
    .target_i      (target),
    .ofs_i         (ofs[1:0]),
    .home_i        ('0),
    .track_anchor_i ('0),
    .cap_status_i  ('0),
    .cap_rdata_i   ('0),
    .cap_ctl_o     (cap_ctl_two),
    .sector_cfg_o  (sector_cfg_two),
    .enable_o      (enable_two),
    .zone_ready_o  (zone_ready_two),
    .zone_valid_o  (zone_valid_two),
    .reader_mask_o (reader_mask_two),
    .preset_coef_o (preset_coef_two),
    .irq_o         (irq_two)
  );

  initial clk = 1'b0;
  always #0.87 clk = !clk;

  // The monitor is checked in the same bench. Its error beat follows the
  // deep decisions of the same beat by one cycle, as in the core.
  urn_sector_cfg_t                mon_cfg;
  urn_err_beat_t                  mon_beat;
  urn_err_beat_t                  mon_err_q;
  urn_mon_result_t                mon_result;
  urn_deep_dec_t                  cap_deep;
  urn_adc_beat_t [NumReaders-1:0] cap_adc;
  logic                           servo_gate;

  always_ff @(posedge clk) begin
    mon_err_q <= mon_beat;
  end

  always_comb begin
    cap_deep      = '0;
    cap_deep.ctl  = mon_beat.ctl;
    cap_deep.bits = deep_bits;
  end

  urn_mon #(
    .NUM_READERS (NumReaders)
  ) u_mon (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (mon_cfg),
    .err_i        (mon_err_q),
    .result_o     (mon_result),
    .adc_i        (cap_adc),
    .rd_gate_i    (rd_gate),
    .servo_gate_i (servo_gate),
    .deep_i       (cap_deep),
    .cap_ctl_i    (cap_ctl),
    .cap_status_o (cap_status),
    .cap_rdata_o  (cap_rdata)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic void check_eq(input logic [31:0] got, input logic [31:0] exp,
                                   input string what);
    check(got === exp, $sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
  endfunction

  // ===========================================================================
  // Stimulus of the other units
  // ===========================================================================

  // coefficients change every cycle so the snapshot cycle is visible
  logic [11:0]      coef_count = '0;
  urn_event_t       event_drive;
  logic [LANES-1:0] deep_bits;

  always_ff @(posedge clk) begin
    coef_count <= coef_count + 12'd1;
  end

  always_comb begin
    for (int r = 0; r < NumReaders; r++) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        coef[r][t] = coef_t'(coef_count + 12'(r * 256 + t * 16));
      end
    end
    for (int t = 0; t < TARGET_TAPS; t++) begin
      target[t] = tap_t'(coef_count[9:0] + 10'(t * 32));
    end
  end

  assign events = event_drive;

  // ===========================================================================
  // APB master
  // ===========================================================================

  logic [31:0] last_rdata;
  logic        last_err;
  int          last_waits;
  coef_t       [NumReaders-1:0][FIR_TAPS-1:0] done_coef;
  tap_t        [TARGET_TAPS-1:0] done_target;
  urn_event_t  access_event;   // driven on the completion cycle
  int          done_cycle;
  int          setup_cycle;
  int          cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    setup_cycle = cycle;
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    // the access event falls on the completion cycle, with pready high
    forever begin
      event_drive = bus_ready ? access_event : '0;
      @(posedge clk);
      if (bus_ready) begin
        break;
      end
      last_waits++;
      @(negedge clk);
    end
    last_rdata  = bus_rdata;
    last_err    = bus_err;
    done_coef   = coef;
    done_target = target;
    done_cycle  = cycle;
    @(negedge clk);
    psel         = 1'b0;
    penable      = 1'b0;
    event_drive  = '0;
    access_event = '0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strobe = 4'hF);
    apb(1'b1, addr, data, strobe);
    check(!last_err, $sformatf("write 0x%03h without error", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what);
    apb(1'b0, addr, 32'h0, 4'h0);
    check(!last_err, $sformatf("read 0x%03h without error", addr));
    check_eq(last_rdata, exp, what);
  endtask

  function automatic logic [11:0] hdr(input string name);
    int value;
    value = urn_hdr(name);
    if (value < 0) begin
      $fatal(1, "header has no %s", name);
    end
    return 12'(value);
  endfunction

  function automatic logic [31:0] hdr32(input string name);
    int value;
    value = urn_hdr(name);
    if (value == -1) begin
      $fatal(1, "header has no %s", name);
    end
    return 32'(value);
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // ===========================================================================
  // Register model, written from the interface section
  // ===========================================================================

  // stored image and writable bits of every plain read-write register
  logic [31:0] model_image [logic [11:0]];
  logic [31:0] model_bits  [logic [11:0]];
  logic [31:0] model_zone  [ZONES][ZONE_WORDS];
  logic [31:0] model_stage [ZONE_WORDS];
  logic [ZONE_WORDS-1:0] model_stage_mask;
  int          model_stage_zone;
  logic [31:0] model_preset [logic [11:0]];
  logic [31:0] model_preset_committed [logic [11:0]];
  logic [31:0] model_committed [logic [11:0]];

  function automatic void model_reset();
    model_image.delete();
    model_committed.delete();
    model_preset.delete();
    model_preset_committed.delete();
    model_bits[hdr("CTRL")]         = 32'h000F_3F01;
    model_bits[hdr("SECTOR_FMT")]   = 32'h1F3F_0FFF;
    model_bits[hdr("SYNC_PATTERN")] = 32'hFFFF_FFFF;
    model_bits[hdr("SYNC_WINDOW")]  = 32'h0000_0FFF;
    model_bits[hdr("DATA_LEN")]     = 32'h000F_FFFF;
    model_bits[hdr("INT_ENABLE")]   = 32'h03FF_FFFF;
    model_bits[hdr("CAP_CTRL")]     = 32'h009F_9F73;
    model_bits[hdr("CAP_ADDR")]     = 32'h0000_07FF;
    foreach (model_bits[a]) begin
      model_image[a]     = '0;
      model_committed[a] = '0;
    end
    model_stage_mask = '0;
  endfunction

  function automatic bit model_is_preset(input logic [11:0] addr);
    return (addr >= hdr("PRESET_BASE")) && (addr < hdr("COEF_SNAP_BASE"))
           && (addr[6:5] != 2'd3);
  endfunction

  function automatic bit model_is_zone(input logic [11:0] addr);
    return addr >= hdr("ZONE_BASE");
  endfunction

  function automatic logic [31:0] model_write(input logic [11:0] addr, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] mask;
    mask = strobe_mask(strobe);
    if (model_bits.exists(addr)) begin
      model_image[addr] = ((model_image[addr] & ~mask) | (data & mask)) & model_bits[addr];
    end else if (model_is_preset(addr)) begin
      if (!model_preset.exists(addr)) begin
        model_preset[addr] = '0;
      end
      model_preset[addr] = ((model_preset[addr] & ~mask) | (data & mask)) & 32'h0FFF_0FFF;
    end else if (model_is_zone(addr)) begin
      model_stage[addr[5:2]]      = data;
      model_stage_mask[addr[5:2]] = 1'b1;
      model_stage_zone            = int'(addr[10:6]);
    end
    return 0;
  endfunction

  function automatic void model_commit(input bit discard);
    foreach (model_image[a]) begin
      model_committed[a] = model_image[a];
    end
    foreach (model_preset[a]) begin
      model_preset_committed[a] = model_preset[a];
    end
    if (!discard) begin
      for (int w = 0; w < ZONE_WORDS; w++) begin
        if (model_stage_mask[w]) begin
          model_zone[model_stage_zone][w] = model_stage[w];
        end
      end
    end
    model_stage_mask = '0;
  endfunction

  function automatic logic [31:0] model_zone_read(input int entry, input int word);
    return model_zone[entry][word] & hdr32($sformatf("ZW%0d_STORED_R3", word));
  endfunction

  function automatic logic [31:0] zone_field(input int entry, input string name);
    int          word;
    logic [31:0] mask;
    int          shift;
    word  = urn_hdr({"ZW_", name, "_WORD"});
    mask  = hdr32({"ZW_", name, "_MASK"});
    shift = urn_hdr({"ZW_", name, "_SHIFT"});
    return (model_zone[entry][word] & mask) >> shift;
  endfunction

  // expected decoded entry, built from the header's field layout
  function automatic urn_zone_cfg_t model_decode(input int entry);
    urn_zone_cfg_t cfg;
    cfg             = '0;
    cfg.period      = period_t'(zone_field(entry, "PERIOD"));
    cfg.rate        = rate_t'(zone_field(entry, "RATE"));
    cfg.delay[0]    = delay_t'(zone_field(entry, "DELAY0"));
    cfg.delay[1]    = delay_t'(zone_field(entry, "DELAY1"));
    cfg.delay[2]    = delay_t'(zone_field(entry, "DELAY2"));
    cfg.reader_en   = 3'(zone_field(entry, "READER_EN"));
    cfg.preset_sel  = 2'(zone_field(entry, "PRESET_SEL"));
    cfg.target_len  = 3'(zone_field(entry, "TARGET_LEN"));
    cfg.fir_taps[0] = 5'(zone_field(entry, "FIR_TAPS0"));
    cfg.fir_taps[1] = 5'(zone_field(entry, "FIR_TAPS1"));
    cfg.fir_taps[2] = 5'(zone_field(entry, "FIR_TAPS2"));
    for (int r = 0; r < MAX_READERS; r++) begin
      cfg.reader_rank[r] = 2'(zone_field(entry, $sformatf("READER_RANK%0d", r)));
    end
    for (int t = 0; t < TARGET_TAPS; t++) begin
      cfg.target[t] = tap_t'(zone_field(entry, $sformatf("TARGET%0d", t)));
    end
    cfg.coef_mu     = 4'(zone_field(entry, "COEF_MU"));
    cfg.target_mu   = 4'(zone_field(entry, "TARGET_MU"));
    cfg.align_mu    = 4'(zone_field(entry, "ALIGN_MU"));
    cfg.timing_kp   = 4'(zone_field(entry, "TIMING_KP"));
    cfg.timing_ki   = 4'(zone_field(entry, "TIMING_KI"));
    cfg.dc_mu       = 4'(zone_field(entry, "DC_MU"));
    cfg.gain_mu_acq = 4'(zone_field(entry, "GAIN_MU_ACQ"));
    cfg.gain_mu_trk = 4'(zone_field(entry, "GAIN_MU_TRK"));
    cfg.gain_target = 8'(zone_field(entry, "GAIN_TARGET"));
    cfg.asym[0]     = 8'(zone_field(entry, "ASYM0"));
    cfg.asym[1]     = 8'(zone_field(entry, "ASYM1"));
    cfg.asym[2]     = 8'(zone_field(entry, "ASYM2"));
    cfg.ta_sum_thr  = 10'(zone_field(entry, "TA_SUM_THR"));
    cfg.ta_ovl_thr  = 4'(zone_field(entry, "TA_OVL_THR"));
    cfg.ta_hang     = 8'(zone_field(entry, "TA_HANG"));
    cfg.ta_max      = 12'(zone_field(entry, "TA_MAX"));
    cfg.ta_dead     = 12'(zone_field(entry, "TA_DEAD"));
    cfg.dead_level  = 8'(zone_field(entry, "DEAD_LEVEL"));
    cfg.dead_beats  = 12'(zone_field(entry, "DEAD_BEATS"));
    cfg.corr_thr    = 12'(zone_field(entry, "CORR_THR"));
    cfg.zero_phase  = 12'(zone_field(entry, "ZERO_PHASE"));
    cfg.coef_mu_trk   = 5'(zone_field(entry, "COEF_MU_TRK"));
    cfg.target_mu_trk = 5'(zone_field(entry, "TARGET_MU_TRK"));
    cfg.mu_switch     = 16'(zone_field(entry, "MU_SWITCH"));
    return cfg;
  endfunction

  function automatic urn_glb_cfg_t model_glb();
    urn_glb_cfg_t glb;
    logic [31:0]  ctrl;
    logic [31:0]  fmt;
    ctrl             = model_committed[hdr("CTRL")];
    fmt              = model_committed[hdr("SECTOR_FMT")];
    glb              = '0;
    glb.enable       = ctrl[0];
    glb.freeze       = ctrl[13:8];
    glb.mon_window   = ctrl[19:16];
    glb.preamble_len = fmt[11:0];
    glb.sync_len     = fmt[21:16];
    glb.sync_tol     = fmt[28:24];
    glb.sync_pattern = model_committed[hdr("SYNC_PATTERN")];
    glb.sync_window  = model_committed[hdr("SYNC_WINDOW")][11:0];
    glb.data_len     = model_committed[hdr("DATA_LEN")][19:0];
    return glb;
  endfunction

  // write through the model, checking the error response
  task automatic mwrite(input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strobe = 4'hF);
    apb(1'b1, addr, data, strobe);
    check(!last_err, $sformatf("write 0x%03h accepted", addr));
    void'(model_write(addr, data, strobe));
  endtask

  task automatic mread(input logic [11:0] addr);
    logic [31:0] exp;
    if (model_image.exists(addr)) begin
      exp = model_image[addr];
    end else if (model_is_preset(addr)) begin
      exp = model_preset.exists(addr) ? model_preset[addr] : '0;
    end else begin
      exp = model_zone_read(int'(addr[10:6]), int'(addr[5:2]));
    end
    rd_check(addr, exp, $sformatf("read back 0x%03h", addr));
  endtask

  task automatic commit(input bit discard = 1'b0);
    apb(1'b1, hdr("CMD"), hdr32("CMD_COMMIT_MASK") | (discard ? hdr32("CMD_DISCARD_MASK") : 0),
        4'hF);
    check(!last_err, "commit accepted");
    model_commit(discard);
  endtask

  task automatic command(input string name);
    wr(hdr("CMD"), hdr32({"CMD_", name, "_MASK"}));
  endtask

  task automatic expect_error(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, input string what);
    apb(write, addr, data, strobe);
    check(last_err, {what, " answered with PSLVERR"});
    check_eq(last_rdata, 32'h0, {what, " reads zero"});
  endtask

  // ===========================================================================
  // Sector starts
  // ===========================================================================

  urn_sector_cfg_t start_cfg;

  task automatic wait_ready(input int limit = 200);
    int count;
    count = 0;
    @(posedge clk);
    while (!zone_ready) begin
      @(posedge clk);
      count++;
      if (count > limit) begin
        check(1'b0, "zone copy ready in time");
        return;
      end
    end
  endtask

  // start decided on a beat with the copy ready, sos on the next, as the input
  // stage issues them
  task automatic start_sector();
    @(negedge clk);
    while (!zone_ready) begin
      @(negedge clk);
    end
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    sos   = 1'b1;
    @(posedge clk);
    start_cfg = sector_cfg;
    @(negedge clk);
    sos = 1'b0;
  endtask

  function automatic void check_cfg(input urn_sector_cfg_t cfg, input int entry,
                                    input bit load, input string what);
    check(cfg.zone == model_decode(entry), {what, ": zone fields"});
    check(cfg.glb == model_glb(), {what, ": global fields"});
    check(cfg.zone_idx == ZONE_W'(entry), {what, ": zone index"});
    check(cfg.load_preset == load, {what, ": load_preset"});
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(!pready && !pslverr && !irq, "outputs quiet in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    rd_check(hdr("INFO"), {16'd1, 8'd32, 4'd4, 4'd3}, "INFO");
    foreach (model_bits[a]) begin
      rd_check(a, 32'h0, $sformatf("reset value of 0x%03h", a));
    end
    rd_check(hdr("STICKY"), 32'h0, "STICKY reset");
    rd_check(hdr("INT_STATUS"), 32'h0, "INT_STATUS reset");
    rd_check(hdr("STAGE"), 32'h0, "STAGE reset");
    rd_check(hdr("TA_COUNT0"), 32'h0, "TA_COUNT0 reset");
    rd_check(hdr("DROP_COUNT"), 32'h0, "DROP_COUNT reset");
    rd_check(hdr("PRESET_BASE") + 12'h44, 32'h0, "preset reset");
    rd_check(hdr("COEF_SNAP_BASE") + 12'h24, 32'h0, "snapshot reset");
    check(enable == 1'b0, "disabled after reset");
  endtask

  task automatic test_strobes();
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    for (int i = 0; i < 200; i++) begin
      unique case ($urandom_range(0, 8))
        7: addr = hdr("CAP_CTRL");
        8: addr = hdr("CAP_ADDR");
        0: addr = hdr("CTRL");
        1: addr = hdr("SECTOR_FMT");
        2: addr = hdr("SYNC_PATTERN");
        3: addr = hdr("SYNC_WINDOW");
        4: addr = hdr("DATA_LEN");
        5: addr = hdr("INT_ENABLE");
        default: addr = hdr("PRESET_BASE") + 12'($urandom_range(0, 3) * 128
                        + $urandom_range(0, 2) * 32 + $urandom_range(0, 7) * 4);
      endcase
      data   = $urandom;
      strobe = 4'($urandom);
      mwrite(addr, data, strobe);
      if ($urandom_range(0, 1)) begin
        mread(addr);
      end
    end
    foreach (model_image[a]) begin
      mread(a);
    end
    foreach (model_preset[a]) begin
      mread(a);
    end
  endtask

  task automatic test_errors();
    logic [31:0] prior;
    expect_error(1'b0, 12'h030, 0, 0, "unmapped read 0x030");
    expect_error(1'b1, 12'h030, 32'hFFFF_FFFF, 4'hF, "unmapped write 0x030");
    expect_error(1'b0, 12'h3FC, 0, 0, "unmapped read 0x3FC");
    expect_error(1'b0, hdr("PRESET_BASE") + 12'h060, 0, 0, "preset reader 3 hole");
    expect_error(1'b1, hdr("PRESET_BASE") + 12'h1E0, 32'h1, 4'hF, "preset write to hole");
    expect_error(1'b0, hdr("COEF_SNAP_BASE") + 12'h060, 0, 0, "snapshot reader 3 hole");
    expect_error(1'b0, hdr("TARGET_SNAP_BASE") + 12'h00C, 0, 0, "after target snapshot");
    expect_error(1'b1, hdr("INFO"), 32'hFFFF_FFFF, 4'hF, "write to INFO");
    expect_error(1'b1, hdr("STATUS"), 32'hFFFF_FFFF, 4'hF, "write to STATUS");
    expect_error(1'b1, hdr("DROP_COUNT"), 32'hFFFF_FFFF, 4'hF, "write to DROP_COUNT");
    expect_error(1'b1, hdr("COEF_SNAP_BASE"), 32'hFFFF_FFFF, 4'hF, "write to COEF_SNAP");
    expect_error(1'b1, hdr("MON_SNR"), 32'h1, 4'hF, "write to MON_SNR");
    expect_error(1'b1, hdr("ZONE_BASE") + 12'h084, 32'h1234_5678, 4'h3, "zone partial strobe");
    rd_check(hdr("STAGE"), 32'h0, "no staging after refused writes");

    // a write with no strobe is legal and changes nothing
    prior = model_image[hdr("SYNC_PATTERN")];
    mwrite(hdr("SYNC_PATTERN"), ~prior, 4'h0);
    rd_check(hdr("SYNC_PATTERN"), prior, "zero strobe changes nothing");

    // CMD reads as zero
    rd_check(hdr("CMD"), 32'h0, "CMD reads zero");
  endtask

  // program one full entry and commit
  task automatic program_entry(input int entry);
    for (int w = 0; w < ZONE_WORDS; w++) begin
      mwrite(hdr("ZONE_BASE") + 12'(entry * 64 + w * 4), $urandom);
    end
    commit();
    check(last_waits == 17, $sformatf("commit burst wait states %0d", last_waits));
  endtask

  task automatic test_zone_table();
    for (int e = 0; e < ZONES; e++) begin
      program_entry(e);
    end
    wait_ready();
    for (int i = 0; i < 64; i++) begin
      mread(hdr("ZONE_BASE") + 12'($urandom_range(0, 511) * 4));
      check(last_waits == 2, "zone read has two wait states");
    end
  endtask

  task automatic test_commit_and_start();
    int commit_done;

    // start disabled
    mwrite(hdr("CTRL"), 32'h0);
    commit();
    repeat (2) @(posedge clk);
    check(!enable, "disabled by a commit");

    // enable and a sector format, not yet committed
    mwrite(hdr("CTRL"), 32'h0003_2101);
    mwrite(hdr("SECTOR_FMT"), 32'h0510_00A0);
    mwrite(hdr("SYNC_PATTERN"), 32'hDEAD_BEEF);
    mwrite(hdr("SYNC_WINDOW"), 32'h0000_0123);
    mwrite(hdr("DATA_LEN"), 32'h0001_0000);
    repeat (3) @(posedge clk);
    check(!enable, "shadow write does not enable");

    commit();
    commit_done = done_cycle;
    @(posedge clk);
    check(!enable, "enable not yet on the cycle after the commit");
    @(posedge clk);
    check(enable, "enable on the second cycle after the commit");

    zone = 5'd3;
    wait_ready();
    start_sector();
    check_cfg(start_cfg, 3, 1'b1, "first sector after enable");
    @(posedge clk);
    check(sector_cfg == start_cfg, "active copy holds after the start");

    // same zone again: coefficients carry over
    repeat (70) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 3, 1'b0, "second sector in the zone");

    // preset request forces a load once
    command("PRESET_REQ");
    rd_check(hdr("STATUS"), sector_status(), "preset pending in STATUS");
    start_sector();
    check_cfg(start_cfg, 3, 1'b1, "sector after a preset request");
    start_sector();
    check_cfg(start_cfg, 3, 1'b0, "request consumed");

    // zone change loads presets
    zone = 5'd7;
    start_sector();
    check_cfg(start_cfg, 7, 1'b1, "sector in a new zone");
  endtask

  function automatic logic [31:0] sector_status();
    logic [31:0] status;
    status = '0;
    status[24] = 1'b1;
    status[20:16] = start_cfg.zone_idx;
    status[12:8] = zone;
    status[7] = 1'b1;
    status[6] = rd_gate;
    status[5] = 1'b1;
    status[4] = 1'b1;
    return status;
  endfunction

  // a commit whose completion is followed by a start on the next cycle
  task automatic test_commit_meets_start();
    urn_sector_cfg_t before_cfg;
    int              wait_cycles;

    zone = 5'd9;
    wait_ready();
    mwrite(hdr("SYNC_PATTERN"), 32'h1357_9BDF);
    mwrite(hdr("ZONE_BASE") + 12'(9 * 64), 32'h00AB_CDEF);

    // the start decided in the commit's completion cycle takes the old copies
    fork
      commit();
      begin
        @(negedge clk);
        while (!(psel && penable && pready)) begin
          @(negedge clk);
        end
        // commit completes in this cycle, copy still ready
        check(zone_ready, "copy ready in the commit's completion cycle");
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        sos   = 1'b1;
        @(posedge clk);
        before_cfg = sector_cfg;
        @(negedge clk);
        sos = 1'b0;
      end
    join
    check(before_cfg.glb.sync_pattern != 32'h1357_9BDF, "start after commit has old registers");
    check(before_cfg.zone.period != 24'hAB_CDEF, "start after commit has old zone entry");
    check(!zone_ready, "copy invalid after the commit");

    wait_cycles = 0;
    while (!zone_ready) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(wait_cycles >= 16 && wait_cycles <= 20, $sformatf("prefetch took %0d", wait_cycles));
    repeat (64) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 9, 1'b0, "start after the prefetch has the new values");
  endtask

  // a start decided on the cycle before a commit completes, so that its sos
  // meets the commit
  task automatic test_commit_on_sos();
    urn_sector_cfg_t old_cfg;
    urn_sector_cfg_t meet_cfg;
    int              waits;

    zone = 5'd9;
    wait_ready();
    start_sector();
    old_cfg = start_cfg;

    // first commit measures the wait states of a burst
    mwrite(hdr("ZONE_BASE") + 12'(9 * 64), 32'h0034_5678);
    commit();
    waits = last_waits;
    check(waits >= 2, $sformatf("commit burst waits %0d cycles", waits));
    wait_ready();
    start_sector();
    check_cfg(start_cfg, 9, 1'b0, "start after the measuring commit");
    old_cfg = start_cfg;

    mwrite(hdr("SYNC_PATTERN"), 32'h2468_ACE1);
    mwrite(hdr("ZONE_BASE") + 12'(9 * 64), 32'h00BA_DCFE);
    fork
      commit();
      begin
        @(posedge clk);
        while (!(psel && penable)) begin
          @(posedge clk);
        end
        repeat (waits - 2) @(posedge clk);
        @(negedge clk);
        check(!pready && zone_ready, "copy ready on the cycle before the commit completes");
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        sos   = 1'b1;
        check(pready, "sos on the commit's completion cycle");
        @(posedge clk);
        meet_cfg = sector_cfg;
        @(negedge clk);
        sos = 1'b0;
      end
    join
    check(meet_cfg.glb == old_cfg.glb, "sos meeting the commit has the old registers");
    check(meet_cfg.zone == old_cfg.zone, "sos meeting the commit has the old zone entry");
    check(meet_cfg.zone_idx == old_cfg.zone_idx, "sos meeting the commit keeps the zone index");

    wait_ready();
    start_sector();
    check_cfg(start_cfg, 9, 1'b0, "start after the commit has the new values");
  endtask

  // APB reads of the table while the prefetch runs
  task automatic test_prefetch_against_apb();
    int ready_cycle;
    int change_cycle;

    // without APB reads the copy is ready on the 18th cycle
    @(negedge clk);
    zone = 5'd12;
    change_cycle = cycle;
    @(posedge clk);
    check(!zone_ready, "ready drops on the zone change");
    while (!zone_ready) begin
      @(posedge clk);
    end
    ready_cycle = cycle;
    check(ready_cycle - change_cycle == 18,
          $sformatf("copy ready after %0d cycles", ready_cycle - change_cycle));

    // A read decoded while the prefetch reads waits for the cycle after its
    // last word, and the copy is still ready on the 18th cycle.
    for (int offset = 0; offset <= 19; offset++) begin
      int expected;
      int ready_at;
      wait_ready();
      @(negedge clk);
      zone = 5'(12 + offset % 2 + 1);
      change_cycle = cycle;
      ready_at = -1;
      fork
        begin
          @(posedge clk);
          while (!zone_ready) begin
            @(posedge clk);
          end
          ready_at = cycle;
        end
        begin
          if (offset > 0) begin
            repeat (offset - 1) @(posedge clk);
          end else begin
            #0.1;
          end
          mread(hdr("ZONE_BASE") + 12'($urandom_range(0, 511) * 4));
        end
      join
      // decoded on d, read on the first free cycle g from d, ready on g + 2
      begin
        int decoded;
        int granted;
        decoded  = setup_cycle + 1;
        granted  = (decoded > change_cycle && decoded <= change_cycle + 16) ? change_cycle + 17 :
                   decoded;
        expected = granted - decoded + 2;
      end
      check(last_waits == expected,
            $sformatf("read %0d cycles after the restart waits %0d, expected %0d",
                      setup_cycle - change_cycle, last_waits, expected));
      check(ready_at - change_cycle == 18,
            $sformatf("copy ready after %0d cycles under a read", ready_at - change_cycle));
    end

    // a commit burst inside a prefetch holds it, and the restart at the
    // commit begins a new count
    begin
      int ready_at;
      wait_ready();
      mwrite(hdr("ZONE_BASE") + 12'(30 * 64 + 8 * 4), $urandom);
      @(negedge clk);
      zone = (zone == 5'd12) ? 5'd13 : 5'd12;
      change_cycle = cycle;
      commit();
      check(done_cycle - change_cycle == 19,
            $sformatf("commit completes %0d cycles after the change", done_cycle - change_cycle));
      ready_at = -1;
      while (!zone_ready && cycle < done_cycle + 40) begin
        @(posedge clk);
      end
      ready_at = cycle;
      check(ready_at - done_cycle == 18,
            $sformatf("copy ready %0d cycles after the commit", ready_at - done_cycle));
    end

    // back-to-back reads through a prefetch
    @(negedge clk);
    zone = 5'd13;
    for (int i = 0; i < 20; i++) begin
      mread(hdr("ZONE_BASE") + 12'($urandom_range(0, 511) * 4));
    end
    wait_ready();
    repeat (64) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 13, 1'b1, "copy fetched under APB reads");

    // zone index changes in the middle of a prefetch
    @(negedge clk);
    zone = 5'd14;
    repeat (5) @(negedge clk);
    zone = 5'd15;
    repeat (3) @(negedge clk);
    check(!zone_ready, "not ready during the restarted prefetch");
    wait_ready();
    repeat (64) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 15, 1'b1, "copy of the last zone index");
  endtask

  // A commit write whose master lets go of the bus in the burst, or changes the
  // request in it. The commit completes with the request as decoded.
  task automatic commit_under_rogue_master(input int entry, input bit drop, input int waits,
                                           input string what);
    int          readies;
    logic [31:0] pattern;

    for (int w = 0; w < ZONE_WORDS; w++) begin
      mwrite(hdr("ZONE_BASE") + 12'(entry * 64 + w * 4), $urandom);
    end
    mwrite(hdr("SECTOR_FMT"), $urandom);

    readies = 0;
    fork
      begin : count_readies
        forever begin
          @(posedge clk);
          if (pready) begin
            readies++;
          end
        end
      end
    join_none

    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = hdr("CMD");
    pwdata  = hdr32("CMD_COMMIT_MASK");
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (waits) @(negedge clk);
    pwrite = 1'b0;
    paddr  = hdr("ZONE_BASE") + 12'(((entry + 1) % ZONES) * 64);
    pwdata = hdr32("CMD_DISCARD_MASK");
    pstrb  = 4'($urandom);
    if (drop) begin
      psel    = 1'b0;
      penable = 1'b0;

      // a new transfer started at once waits for the end of the burst
      model_commit(1'b0);
      pattern = $urandom;
      mwrite(hdr("SYNC_PATTERN"), pattern);
      check(readies == 1, $sformatf("%s: one ready, for the new write (%0d)", what, readies));
    end else begin
      while (!pready) begin
        @(negedge clk);
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      check(readies == 1, $sformatf("%s: one ready (%0d)", what, readies));
      model_commit(1'b0);
    end
    disable count_readies;

    rd_check(hdr("STAGE"), 32'(entry), {what, ": staging emptied"});
    for (int w = 0; w < ZONE_WORDS; w++) begin
      mread(hdr("ZONE_BASE") + 12'(entry * 64 + w * 4));
    end
    if (drop) begin
      mread(hdr("SYNC_PATTERN"));
    end
    zone = ZONE_W'(entry);
    wait_ready();
    start_sector();
    check_cfg(start_cfg, entry, 1'b1, {what, ": sector after the commit"});
  endtask

  task automatic test_rogue_master();
    logic [31:0] prior;
    int          readies;

    for (int i = 0; i < 6; i++) begin
      commit_under_rogue_master(20 + i, i % 2 == 0, $urandom_range(0, 15),
                                $sformatf("rogue master %0d", i));
    end

    // a plain write, a table read or a preset write let go in its wait state gets no ready
    for (int i = 0; i < 3; i++) begin
      logic [11:0] written;
      written = (i == 2) ? hdr("PRESET_BASE") + 12'h0A8 : hdr("SYNC_PATTERN");
      if (i == 2) begin
        prior = model_preset.exists(written) ? model_preset[written] : '0;
      end else begin
        prior = model_image[written];
      end
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = (i != 1);
      paddr   = (i == 1) ? hdr("ZONE_BASE") + 12'h044 : written;
      pwdata  = ~prior;
      pstrb   = 4'hF;
      @(negedge clk);
      psel    = 1'b0;
      readies = 0;
      repeat (8) begin
        @(posedge clk);
        readies += int'(pready);
      end
      check(readies == 0, $sformatf("no ready for a transfer let go (%0d)", readies));
      rd_check(written, prior, "a write let go changes nothing");
    end
  endtask

  // half-written entry: staged words stay out of the table until the commit
  task automatic test_half_written_entry();
    logic [31:0] old_period;

    zone = 5'd4;
    wait_ready();
    old_period = model_zone[5][0];
    for (int w = 0; w < 8; w++) begin
      mwrite(hdr("ZONE_BASE") + 12'(5 * 64 + w * 4), $urandom);
    end
    rd_check(hdr("STAGE"), {16'h00FF, 16'd5}, "eight words staged for entry 5");
    mread(hdr("ZONE_BASE") + 12'(5 * 64));
    check(last_rdata == (old_period & 32'h00FF_FFFF), "staged word not visible");

    // another entry is refused while entry 5 is staged
    expect_error(1'b1, hdr("ZONE_BASE") + 12'(6 * 64), 32'h1, 4'hF, "write to entry 6");

    // zone changes to 5 with read gate low, and the sector starts
    rd_gate = 1'b0;
    zone    = 5'd5;
    wait_ready();
    rd_gate = 1'b1;
    repeat (64) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 5, 1'b1, "sector takes the committed entry 5 only");

    // software finishes the entry and commits
    for (int w = 8; w < ZONE_WORDS; w++) begin
      mwrite(hdr("ZONE_BASE") + 12'(5 * 64 + w * 4), $urandom);
    end
    commit();
    rd_check(hdr("STAGE"), {16'h0000, 16'd5}, "staging empty after commit");
    rd_gate = 1'b0;
    repeat (64) @(posedge clk);
    start_sector();
    check_cfg(start_cfg, 5, 1'b0, "next sector takes the whole new entry");
    for (int w = 0; w < ZONE_WORDS; w++) begin
      mread(hdr("ZONE_BASE") + 12'(5 * 64 + w * 4));
    end

    // discard drops staged words
    mwrite(hdr("ZONE_BASE") + 12'(6 * 64 + 8), 32'hFFFF_FFFF);
    commit(1'b1);
    check(last_waits == 1, "commit with discard has no burst");
    mread(hdr("ZONE_BASE") + 12'(6 * 64 + 8));
  endtask

  task automatic test_w1c_race();
    urn_event_t ev;
    logic [31:0] abort_bit;
    abort_bit = 32'h1 << urn_hdr("EV_ABORT_SHIFT");

    // plain set and clear
    ev         = '0;
    ev.aborted = 1'b1;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("STICKY"), abort_bit, "ABORT sticky");
    wr(hdr("STICKY"), abort_bit);
    rd_check(hdr("STICKY"), 32'h0, "ABORT cleared");

    // event in the completion cycle of the clear: the bit stays set
    wr(hdr("STICKY"), 32'h0);
    access_event = ev;
    apb(1'b1, hdr("STICKY"), abort_bit, 4'hF);
    rd_check(hdr("STICKY"), abort_bit, "set wins over a clear in the same cycle");
    access_event = ev;
    apb(1'b1, hdr("INT_STATUS"), abort_bit, 4'hF);
    rd_check(hdr("INT_STATUS") , abort_bit, "interrupt set wins over its clear");

    // a clear on a byte lane without strobe does nothing
    wr(hdr("STICKY"), abort_bit, 4'hE);
    rd_check(hdr("STICKY"), abort_bit, "clear without strobe keeps the bit");
    wr(hdr("STICKY"), abort_bit, 4'h1);
    rd_check(hdr("STICKY"), 32'h0, "clear with strobe");

    // interrupt line follows status and enable by one cycle
    wr(hdr("INT_ENABLE"), 32'h0);
    repeat (2) @(posedge clk);
    check(!irq, "no irq with every enable clear");
    apb(1'b0, hdr("INT_STATUS"), 32'h0, 4'h0);
    check((last_rdata & abort_bit) != 0, "ABORT still pending");
    wr(hdr("INT_ENABLE"), abort_bit);
    @(posedge clk);
    check(!irq, "irq one cycle after the enable is visible");
    @(posedge clk);
    check(irq, "irq raised for an enabled pending bit");
    wr(hdr("INT_STATUS"), abort_bit);
    @(posedge clk);
    check(irq, "irq still high one cycle after the clear");
    @(posedge clk);
    check(!irq, "irq cleared with the status");
    wr(hdr("INT_ENABLE"), 32'h0);
  endtask

  task automatic test_dead_mask();
    urn_event_t ev;
    zone = 5'd20;
    model_zone[20][3] = 32'h0007_0000;
    mwrite(hdr("ZONE_BASE") + 12'(20 * 64 + 12), model_zone[20][3]);
    commit();
    repeat (64) @(posedge clk);
    start_sector();
    check(reader_mask == 3'b111, "all readers enabled");
    ev      = '0;
    ev.dead = 3'b010;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    check(reader_mask == 3'b101, "dead reader masked");
    wr(hdr("STICKY"), 32'h1 << (urn_hdr("EV_DEAD_SHIFT") + 1));
    check(reader_mask == 3'b111, "reader unmasked after the clear");
  endtask

  task automatic test_snapshot();
    coef_t [NumReaders-1:0][FIR_TAPS-1:0] snap_coef;
    tap_t  [TARGET_TAPS-1:0]              snap_target;
    apb(1'b1, hdr("CMD"), hdr32("CMD_SNAPSHOT_MASK"), 4'hF);
    check(!last_err, "snapshot accepted");
    snap_coef   = done_coef;
    snap_target = done_target;
    for (int r = 0; r < NumReaders; r++) begin
      for (int p = 0; p < FIR_TAPS / 2; p++) begin
        rd_check(hdr("COEF_SNAP_BASE") + 12'(r * 32 + p * 4),
                 {4'd0, snap_coef[r][2*p+1], 4'd0, snap_coef[r][2*p]},
                 $sformatf("snapshot reader %0d pair %0d", r, p));
      end
    end
    rd_check(hdr("TARGET_SNAP_BASE"), {6'd0, snap_target[1], 6'd0, snap_target[0]},
             "target snapshot 0 and 1");
    rd_check(hdr("TARGET_SNAP_BASE") + 12'd4, {6'd0, snap_target[3], 6'd0, snap_target[2]},
             "target snapshot 2 and 3");
    rd_check(hdr("TARGET_SNAP_BASE") + 12'd8, {22'd0, snap_target[4]}, "target snapshot 4");
  endtask

  task automatic test_counters();
    urn_event_t ev;
    ev          = '0;
    ev.ta_start = 3'b001;
    ev.drop     = 1'b1;
    ev.comb_sat = 1'b1;
    repeat (5) begin
      @(negedge clk);
      event_drive = ev;
    end
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("TA_COUNT0"), 32'd5, "TA count");
    rd_check(hdr("DROP_COUNT"), 32'd5, "drop count");
    rd_check(hdr("COMB_SAT_COUNT"), 32'd5, "saturation count");
    access_event = ev;
    apb(1'b1, hdr("CMD"), hdr32("CMD_CLEAR_COUNTERS_MASK"), 4'hF);
    rd_check(hdr("TA_COUNT0"), 32'd1, "event on the clear cycle counts one");
    rd_check(hdr("DROP_COUNT"), 32'd1, "drop on the clear cycle counts one");
  endtask

  task automatic test_presets();
    coef_t exp;
    // zone 21 selects preset set 2
    model_zone[21][3] = 32'h0207_0000;
    mwrite(hdr("ZONE_BASE") + 12'(21 * 64 + 12), model_zone[21][3]);
    for (int r = 0; r < NumReaders; r++) begin
      for (int p = 0; p < FIR_TAPS / 2; p++) begin
        mwrite(hdr("PRESET_BASE") + 12'(2 * 128 + r * 32 + p * 4), $urandom);
      end
    end
    commit();
    zone = 5'd21;
    repeat (64) @(posedge clk);
    start_sector();
    @(posedge clk);
    for (int r = 0; r < NumReaders; r++) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        logic [31:0] word;
        word = model_preset_committed[hdr("PRESET_BASE") + 12'(2 * 128 + r * 32 + (t / 2) * 4)];
        exp  = (t % 2 == 0) ? word[11:0] : word[27:16];
        check(preset_coef[r][t] == exp, $sformatf("preset reader %0d tap %0d", r, t));
      end
    end
  endtask

  task automatic test_reset_in_traffic();
    // reset in the middle of a zone read, then an access in the first cycle out
    fork
      apb(1'b0, hdr("ZONE_BASE") + 12'h010, 32'h0, 4'h0);
      begin
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    psel    = 1'b0;
    penable = 1'b0;
    apply_reset(3);
    check(!zone_ready && !enable, "zone copy and enable cleared by reset");
    wr(hdr("SYNC_PATTERN"), 32'h0F0F_0F0F);
    void'(model_write(hdr("SYNC_PATTERN"), 32'h0F0F_0F0F, 4'hF));
    mread(hdr("SYNC_PATTERN"));
    mread(hdr("CTRL"));

    // setup phase in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = hdr("INFO");
    model_reset();
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(!pready, "access in the first cycle after reset has its wait state");
    @(posedge clk);
    check(pready && !pslverr, "access in the first cycle after reset completes");
    check_eq(prdata, {16'd1, 8'd32, 4'd4, 4'd3}, "INFO read in the first cycle after reset");
    @(negedge clk);

    // a transfer held through reset is served after it
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = 1'b1;
    paddr   = hdr("SYNC_WINDOW");
    pwdata  = 32'h0000_0ABC;
    pstrb   = 4'hF;
    rst_n   = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready, "no ready while in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
    while (!pready) begin
      @(posedge clk);
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    void'(model_write(hdr("SYNC_WINDOW"), 32'h0000_0ABC, 4'hF));
    mread(hdr("SYNC_WINDOW"));
  endtask


  // ===========================================================================
  // Zone entries committed since reset
  // ===========================================================================

  task automatic wait_copy(input logic [ZONE_W-1:0] entry);
    @(negedge clk);
    zone = entry;
    repeat (2) @(posedge clk);
    wait_ready();
  endtask

  // no entry is valid after the first reset
  task automatic test_zone_invalid_at_start();
    for (int e = 0; e < 4; e++) begin
      wait_copy(ZONE_W'(e * 9));
      check(!zone_valid, $sformatf("entry %0d invalid before any commit", e * 9));
    end
    wait_copy(5'd0);
  endtask

  // the refusal event of the input stage sets its status bits
  task automatic test_zone_invalid_event();
    urn_event_t  ev;
    logic [31:0] bit11;
    bit11           = 32'h1 << urn_hdr("EV_ZONE_INVALID_SHIFT");
    ev              = '0;
    ev.zone_invalid = 1'b1;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("STICKY"), bit11, "ZONE_INVALID sticky");
    rd_check(hdr("INT_STATUS"), bit11, "ZONE_INVALID interrupt status");
    wr(hdr("STICKY"), bit11);
    wr(hdr("INT_STATUS"), bit11);
    rd_check(hdr("STICKY"), 32'h0, "ZONE_INVALID cleared");
  endtask

  // the estimator's pulse for a sector without a load
  task automatic test_no_load_event();
    urn_event_t  ev;
    logic [31:0] bit24;
    bit24      = 32'h1 << urn_hdr("EV_NO_LOAD_SHIFT");
    ev         = '0;
    ev.no_load = 1'b1;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("STICKY"), bit24, "NO_LOAD sticky");
    rd_check(hdr("INT_STATUS"), bit24, "NO_LOAD interrupt status");
    wr(hdr("INT_ENABLE"), bit24);
    repeat (2) @(posedge clk);
    check(irq, "irq raised for NO_LOAD");
    wr(hdr("INT_ENABLE"), 32'h0);
    wr(hdr("STICKY"), bit24);
    wr(hdr("INT_STATUS"), bit24);
    rd_check(hdr("STICKY"), 32'h0, "NO_LOAD cleared");
    rd_check(hdr("INT_STATUS"), 32'h0, "NO_LOAD interrupt cleared");
  endtask

  // the monitor's slip pulse
  task automatic test_slip_event();
    urn_event_t  ev;
    logic [31:0] bit25;
    bit25   = 32'h1 << urn_hdr("EV_SLIP_SHIFT");
    ev      = '0;
    ev.slip = 1'b1;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("STICKY"), bit25, "SLIP sticky");
    rd_check(hdr("INT_STATUS"), bit25, "SLIP interrupt status");
    wr(hdr("INT_ENABLE"), bit25);
    repeat (2) @(posedge clk);
    check(irq, "irq raised for SLIP");
    wr(hdr("INT_ENABLE"), 32'h0);
    wr(hdr("STICKY"), bit25);
    wr(hdr("INT_STATUS"), bit25);
    rd_check(hdr("STICKY"), 32'h0, "SLIP cleared");
    rd_check(hdr("INT_STATUS"), 32'h0, "SLIP interrupt cleared");
  endtask

  // after a later reset the table keeps its words and every flag is clear
  task automatic test_zone_invalid_after_reset();
    wait_copy(5'd3);
    check(!zone_valid, "entry 3 invalid after reset");
    for (int w = 0; w < ZONE_WORDS; w++) begin
      mread(hdr("ZONE_BASE") + 12'(3 * 64 + w * 4));
    end

    // a commit with discard, or with nothing staged, makes nothing valid
    mwrite(hdr("ZONE_BASE") + 12'(3 * 64 + 8), $urandom);
    commit(1'b1);
    commit();
    wait_copy(5'd3);
    check(!zone_valid, "discarded words leave entry 3 invalid");

    // one committed word makes the entry valid, and only that entry
    mwrite(hdr("ZONE_BASE") + 12'(3 * 64 + 4), $urandom);
    commit();
    wait_copy(5'd3);
    check(zone_valid, "entry 3 valid after one committed word");
    wait_copy(5'd4);
    check(!zone_valid, "entry 4 still invalid");
    wait_copy(5'd3);
    check(zone_valid, "entry 3 valid again after a zone change");
  endtask

  // ===========================================================================
  // Reader offsets
  // ===========================================================================

  task automatic test_offsets();
    for (int i = 0; i < 20; i++) begin
      for (int r = 0; r < NumReaders; r++) begin
        ofs[r] = ofs_t'($urandom);
      end
      for (int r = 0; r < NumReaders; r++) begin
        rd_check(hdr("OFFSET0") + 12'(4 * r), {13'd0, ofs[r]}, $sformatf("OFFSET%0d", r));
      end
    end
    target_two = 1'b1;
    rd_check(hdr("OFFSET1"), {13'd0, ofs[1]}, "OFFSET1 of the two-reader build");
    rd_check(hdr("OFFSET2"), 32'h0, "OFFSET2 of the two-reader build reads zero");
    target_two = 1'b0;
    expect_error(1'b1, hdr("OFFSET0"), 32'h1, 4'hF, "write to OFFSET0");
    expect_error(1'b0, 12'h07C, 0, 0, "unmapped read 0x07C");
  endtask

  // ===========================================================================
  // Capture buffer through the registers, written from the monitor section
  // ===========================================================================

  logic [CAP_W-1:0] cap_in_at  [int];
  urn_err_beat_t    cap_err_at [int];
  logic [LANES-1:0] cap_dec_at [int];
  logic             gate_prev;
  logic             servo_prev;
  logic [LANES-1:0] dec_prev;
  bit               cap_drive;

  // beats of every cycle at the capture points, indexed by cycle
  always @(posedge clk) begin
    if (rst_n && cap_drive) begin
      logic [CAP_W-1:0] rec;
      rec = '0;
      for (int r = 0; r < NumReaders; r++) begin
        rec[50 * r +: 50] = cap_adc[r];
      end
      rec[150] = gate_prev;
      rec[151] = servo_prev;
      cap_in_at[cycle]  = rec;
      cap_err_at[cycle] = mon_err_q;
      cap_dec_at[cycle] = dec_prev;
    end
    gate_prev  = rd_gate;
    servo_prev = servo_gate;
    dec_prev   = deep_bits;
  end

  always @(negedge clk) begin
    if (cap_drive) begin
      for (int r = 0; r < NumReaders; r++) begin
        cap_adc[r] = urn_adc_beat_t'($bits(urn_adc_beat_t)'({$urandom, $urandom}));
      end
      servo_gate = 1'($urandom);
      deep_bits  = LANES'($urandom);
    end
  end

  function automatic logic [CAP_W-1:0] out_record(input int at, input int shift);
    logic [CAP_W-1:0] rec;
    urn_err_beat_t    beat;
    int               e;
    rec  = '0;
    beat = cap_err_at[at];
    for (int k = 0; k < int'(beat.ctl.n); k++) begin
      e = int'(beat.err[k]) >>> shift;
      e = (e > 31) ? 31 : ((e < -32) ? -32 : e);
      rec[10 * k +: 10]    = 10'(int'(beat.sample[k]) >>> 2);
      rec[80 + 6 * k +: 6] = 6'(e);
      rec[128 + k]         = cap_dec_at[at][k];
      rec[136 + k]         = beat.erase[k];
    end
    rec[152:144] = beat.ctl;
    return rec;
  endfunction

  function automatic logic [31:0] cap_ctrl(input bit source, input bit wrap, input int shift,
                                           input bit start_en, input int start_sel,
                                           input bit stop_en, input int stop_sel);
    return (32'(source) << urn_hdr("CAP_CTRL_SOURCE_SHIFT"))
           | (32'(wrap) << urn_hdr("CAP_CTRL_WRAP_SHIFT"))
           | (32'(shift) << urn_hdr("CAP_CTRL_ERR_SHIFT_SHIFT"))
           | (32'(start_en) << urn_hdr("CAP_CTRL_START_EN_SHIFT"))
           | (32'(start_sel) << urn_hdr("CAP_CTRL_START_SEL_SHIFT"))
           | (32'(stop_en) << urn_hdr("CAP_CTRL_STOP_EN_SHIFT"))
           | (32'(stop_sel) << urn_hdr("CAP_CTRL_STOP_SEL_SHIFT"));
  endfunction

  function automatic logic [31:0] cap_status_word(input int state, input bit wrapped,
                                                  input int oldest, input int count);
    return (32'(state) << urn_hdr("CAP_STATUS_STATE_SHIFT"))
           | (32'(wrapped) << urn_hdr("CAP_STATUS_WRAPPED_SHIFT"))
           | (32'(oldest) << urn_hdr("CAP_STATUS_OLDEST_SHIFT"))
           | (32'(count) << urn_hdr("CAP_STATUS_COUNT_SHIFT"));
  endfunction

  // one stored beat through CAP_ADDR and the five data words
  task automatic cap_read_beat(input int addr, input logic [CAP_W-1:0] exp, input string what);
    logic [159:0] padded;
    padded = 160'(exp);
    wr(hdr("CAP_ADDR"), 32'(addr));
    for (int w = 0; w < 5; w++) begin
      rd_check(hdr("CAP_DATA0") + 12'(4 * w), padded[32 * w +: 32],
               $sformatf("%s, address %0d word %0d", what, addr, w));
      check(last_waits == 2, "capture data read has two wait states");
    end
  endtask

  task automatic cap_command(input string name, output int done);
    apb(1'b1, hdr("CMD"), hdr32({"CMD_", name, "_MASK"}), 4'hF);
    check(!last_err, {name, " accepted"});
    done = done_cycle;
  endtask

  task automatic test_capture();
    int arm_cycle;
    int stop_cycle;
    int count;
    int first;
    int last;
    int oldest;

    cap_drive = 1'b1;
    rd_check(hdr("CAP_STATUS"), 32'h0, "capture idle");

    // input side from the arm to a stop command
    wr(hdr("CAP_CTRL"), cap_ctrl(0, 0, 0, 0, 0, 0, 0));
    void'(model_write(hdr("CAP_CTRL"), cap_ctrl(0, 0, 0, 0, 0, 0, 0), 4'hF));
    cap_command("CAP_ARM", arm_cycle);
    repeat (30) @(posedge clk);
    expect_error(1'b0, hdr("CAP_DATA2"), 0, 0, "capture data read while running");
    check(last_waits == 1, "refused data read has one wait state");
    cap_command("CAP_STOP", stop_cycle);
    count = stop_cycle - arm_cycle;
    rd_check(hdr("CAP_STATUS"), cap_status_word(3, 0, 0, count), "stopped after the command");
    for (int i = 0; i < count; i += (i < 3 || i > count - 4) ? 1 : 7) begin
      cap_read_beat(i, cap_in_at[arm_cycle + i], "input beat");
    end

    // output side between a start and a stop event
    for (int shift = 0; shift < 8; shift += 3) begin
      wr(hdr("CAP_CTRL"), cap_ctrl(1, 0, shift, 1, urn_hdr("EV_SECTOR_START_SHIFT"), 1,
                                   urn_hdr("EV_ABORT_SHIFT")));
      cap_command("CAP_ARM", arm_cycle);
      first = 0;
      last  = 0;
      for (int b = 0; b < 60; b++) begin
        urn_event_t ev;
        @(negedge clk);
        mon_beat = '0;
        mon_beat.ctl.n = cnt_t'($urandom_range(0, 8));
        mon_beat.ctl.mark.sos = 1'($urandom);
        mon_beat.ctl.mark.eos = 1'($urandom);
        mon_beat.erase = LANES'($urandom);
        for (int k = 0; k < LANES; k++) begin
          mon_beat.err[k]    = err_sample_t'($urandom);
          mon_beat.sample[k] = comb_sample_t'($urandom);
        end
        ev = '0;
        if (b == 10) begin
          ev.sector_start = 1'b1;
          first = cycle;
        end
        if (b == 12) begin
          ev.sector_start = 1'b1;
        end
        if (b == 45) begin
          ev.aborted = 1'b1;
          last = cycle;
        end
        event_drive = ev;
      end
      @(negedge clk);
      mon_beat    = '0;
      event_drive = '0;
      count = last - first + 1;
      rd_check(hdr("CAP_STATUS"), cap_status_word(3, 0, 0, count),
               $sformatf("output capture, shift %0d", shift));
      for (int i = 0; i < count; i += 5) begin
        cap_read_beat(i, out_record(first + i, shift), "output beat");
      end
    end

    // wrap until a stop command, then read around the oldest beat
    wr(hdr("CAP_CTRL"), cap_ctrl(0, 1, 0, 0, 0, 0, 0));
    cap_command("CAP_ARM", arm_cycle);
    repeat (2100) @(posedge clk);
    cap_command("CAP_STOP", stop_cycle);
    count  = stop_cycle - arm_cycle;
    oldest = count % 2048;
    rd_check(hdr("CAP_STATUS"), cap_status_word(3, 1, oldest, 2048), "wrapped capture");
    for (int i = 0; i < 2048; i += (i < 2 || i > 2045) ? 1 : 301) begin
      cap_read_beat((oldest + i) % 2048, cap_in_at[stop_cycle - 2048 + i], "wrapped beat");
    end

    // armed on an event that never comes, then stopped
    wr(hdr("CAP_CTRL"), cap_ctrl(0, 0, 0, 1, 13, 0, 0));
    cap_command("CAP_ARM", arm_cycle);
    rd_check(hdr("CAP_STATUS"), cap_status_word(1, 0, 0, 0), "armed");
    expect_error(1'b0, hdr("CAP_DATA0"), 0, 0, "capture data read while armed");
    cap_command("CAP_STOP", stop_cycle);
    rd_check(hdr("CAP_STATUS"), cap_status_word(3, 0, 0, 0), "stopped with nothing stored");

    // read-only and unmapped neighbours
    expect_error(1'b1, hdr("CAP_STATUS"), 32'h1, 4'hF, "write to CAP_STATUS");
    expect_error(1'b1, hdr("CAP_DATA4"), 32'h1, 4'hF, "write to CAP_DATA4");
    expect_error(1'b0, 12'h0A0, 0, 0, "unmapped read 0x0A0");

    // a capture abandoned by reset keeps what it wrote
    wr(hdr("CAP_CTRL"), cap_ctrl(0, 0, 0, 0, 0, 0, 0));
    cap_command("CAP_ARM", arm_cycle);
    repeat (40) @(posedge clk);
    apply_reset(3);
    rd_check(hdr("CAP_STATUS"), 32'h0, "capture idle after reset");
    rd_check(hdr("CAP_CTRL"), 32'h0, "CAP_CTRL reset");
    cap_read_beat(0, cap_in_at[arm_cycle], "beat kept through reset");
    cap_read_beat(7, cap_in_at[arm_cycle + 7], "beat kept through reset");
    cap_drive = 1'b0;
  endtask

  // ===========================================================================
  // Monitor model, written from the monitor section
  // ===========================================================================

  typedef struct {
    longint unsigned mse;
    longint unsigned power;
    int              snr;
    int              cycle;
  } mon_expect_t;

  mon_expect_t mon_queue[$];
  mon_expect_t mon_last;
  int          mon_windows;

  function automatic int log2_q8(input longint unsigned value);
    int lead;
    int frac;
    if (value == 0) begin
      return 0;
    end
    lead = 0;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) begin
        lead = b;
      end
    end
    if (lead >= 8) begin
      frac = int'((value >> (lead - 8)) & 255);
    end else begin
      frac = int'((value << (8 - lead)) & 255);
    end
    return 256 * lead + frac;
  endfunction

  function automatic int snr_q8(input longint unsigned err_sum, input longint unsigned power_sum);
    longint diff;
    if (err_sum == 0) begin
      return 32767;
    end
    diff = longint'(log2_q8(power_sum)) - longint'(log2_q8(err_sum));
    return int'((diff * 3083) >>> 10);
  endfunction

  always @(posedge clk) begin
    if (rst_n && mon_result.valid) begin
      if (mon_queue.size() == 0) begin
        check(1'b0, "monitor result without a completed window");
      end else begin
        mon_expect_t exp;
        exp = mon_queue.pop_front();
        mon_windows++;
        mon_last = exp;
        check(cycle == exp.cycle, $sformatf("monitor result in cycle %0d, expected %0d",
                                            cycle, exp.cycle));
        check(64'(mon_result.mse) == exp.mse, $sformatf("MSE %0d, expected %0d",
                                                        mon_result.mse, exp.mse));
        check(64'(mon_result.power) == exp.power, $sformatf("power %0d, expected %0d",
                                                            mon_result.power, exp.power));
        check(int'(mon_result.snr_db) == exp.snr, $sformatf("SNR %0d, expected %0d",
                                                            mon_result.snr_db, exp.snr));
      end
    end
  end

  task automatic test_monitor();
    longint unsigned err_sum;
    longint unsigned power_sum;
    int              count;
    int              window;
    int              beats;
    int              gap;
    err_sample_t     err;
    comb_sample_t    sample;

    mon_windows = 0;
    count       = 0;
    err_sum     = 0;
    power_sum   = 0;
    window      = 3;
    for (int sector = 0; sector < 12; sector++) begin
      int mon_window;
      int quiet;
      mon_window = (sector < 4) ? sector : $urandom_range(0, 7);
      quiet      = (sector == 5);
      beats      = $urandom_range(40, 400);
      gap        = $urandom_range(1, 30);
      for (int b = 0; b < gap + beats; b++) begin
        @(negedge clk);
        mon_beat                    = '0;
        mon_beat.ctl.n              = cnt_t'($urandom_range(0, 8));
        mon_beat.ctl.mark.in_sector = (b >= gap);
        mon_beat.ctl.mark.sos       = (b == gap);
        mon_beat.ctl.mark.eos       = (b == 0) && (sector > 0);
        if (b == gap) begin
          mon_cfg.glb.mon_window = 4'(mon_window);
          window    = (mon_window < 3) ? 3 : mon_window;
          count     = 0;
          err_sum   = 0;
          power_sum = 0;
        end
        for (int k = 0; k < LANES; k++) begin
          mon_beat.erase[k] = ($urandom_range(0, 9) == 0);
          case ($urandom_range(0, 9))
            0: err = err_sample_t'(-4096);
            1: err = err_sample_t'(4095);
            default: err = err_sample_t'($urandom_range(0, 200)) - 13'sd100;
          endcase
          sample = comb_sample_t'($urandom);
          if (quiet) begin
            err = '0;
          end
          mon_beat.err[k]    = err;
          mon_beat.sample[k] = sample;
          if ((k < int'(mon_beat.ctl.n)) && !mon_beat.erase[k] && mon_beat.ctl.mark.in_sector) begin
            err_sum   += longint'(err * err);
            power_sum += longint'(sample * sample);
            count++;
            if (count == (1 << window)) begin
              mon_expect_t exp;
              exp.mse   = err_sum >> window;
              exp.power = power_sum >> window;
              exp.snr   = snr_q8(err_sum, power_sum);
              exp.cycle = cycle + 11;
              mon_queue.push_back(exp);
              count     = 0;
              err_sum   = 0;
              power_sum = 0;
            end
          end
        end
      end
    end
    @(negedge clk);
    mon_beat = '0;
    repeat (20) @(posedge clk);
    check(mon_queue.size() == 0, $sformatf("%0d monitor results missing", mon_queue.size()));
    check(mon_windows > 100, $sformatf("only %0d monitor windows", mon_windows));
    rd_check(hdr("MON_MSE"), 32'(mon_last.mse), "MON_MSE holds the last window");
    rd_check(hdr("MON_POWER"), 32'(mon_last.power), "MON_POWER holds the last window");
    rd_check(hdr("MON_SNR"), {16'd0, 16'(mon_last.snr)}, "MON_SNR holds the last window");
    apb(1'b0, hdr("INT_STATUS"), 32'h0, 4'h0);
    check(last_rdata[urn_hdr("EV_MON_DONE_SHIFT")], "MON_DONE set");
  endtask

  // fields of the absent reader read as zero in the two-reader build
  task automatic test_two_reader_build();
    urn_event_t ev;
    target_two = 1'b1;
    rd_check(hdr("INFO"), {16'd1, 8'd32, 4'd4, 4'd2}, "INFO of the two-reader build");
    for (int w = 0; w < ZONE_WORDS; w++) begin
      wr(hdr("ZONE_BASE") + 12'(w * 4), 32'hFFFF_FFFF);
    end
    wr(hdr("CMD"), hdr32("CMD_COMMIT_MASK"));
    for (int w = 0; w < ZONE_WORDS; w++) begin
      rd_check(hdr("ZONE_BASE") + 12'(w * 4), hdr32($sformatf("ZW%0d_STORED_R2", w)),
               $sformatf("two-reader zone word %0d", w));
    end
    wr(hdr("PRESET_BASE") + 12'h040, 32'hFFFF_FFFF);
    rd_check(hdr("PRESET_BASE") + 12'h040, 32'h0, "preset of reader 2 reads zero");
    wr(hdr("PRESET_BASE") + 12'h020, 32'h0ABC_0123);
    rd_check(hdr("PRESET_BASE") + 12'h020, 32'h0ABC_0123, "preset of reader 1 stored");
    rd_check(hdr("TA_COUNT2"), 32'h0, "TA count of reader 2 reads zero");
    wr(hdr("CMD"), hdr32("CMD_SNAPSHOT_MASK"));
    rd_check(hdr("COEF_SNAP_BASE") + 12'h040, 32'h0, "snapshot of reader 2 reads zero");
    ev      = '0;
    ev.dead = 3'b111;
    @(negedge clk);
    event_drive = ev;
    @(negedge clk);
    event_drive = '0;
    rd_check(hdr("STICKY"), 32'h3 << urn_hdr("EV_DEAD_SHIFT"), "DEAD of readers 0 and 1 only");
    wr(hdr("INT_ENABLE"), 32'hFFFF_FFFF);
    rd_check(hdr("INT_ENABLE"), 32'h03BB_BFFF, "interrupt enables of two readers");
    target_two = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n        = 1'b1;
    #0.2;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    zone         = '0;
    rd_gate      = 1'b0;
    start        = 1'b0;
    sos          = 1'b0;
    event_drive  = '0;
    access_event = '0;
    seq_state    = SEQ_IDLE;
    mon          = '0;
    mon_cfg      = '0;
    target_two   = 1'b0;
    mon_beat     = '0;
    ofs          = '0;
    cap_adc      = '0;
    servo_gate   = 1'b0;
    deep_bits    = '0;
    cap_drive    = 1'b0;

    apply_reset(4);
    test_reset_values();
    test_zone_invalid_at_start();
    test_zone_invalid_event();
    test_no_load_event();
    test_slip_event();
    test_strobes();
    test_errors();
    test_zone_table();
    test_commit_and_start();
    test_commit_meets_start();
    test_commit_on_sos();
    test_prefetch_against_apb();
    test_rogue_master();
    test_half_written_entry();
    test_w1c_race();
    test_dead_mask();
    test_snapshot();
    test_counters();
    test_presets();
    test_reset_in_traffic();
    test_zone_invalid_after_reset();
    test_offsets();
    test_capture();
    test_monitor();
    test_two_reader_build();

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("PASS tb_regs: %0d checks, %0d monitor windows", checks, mon_windows);
    end else begin
      $display("FAIL tb_regs: %0d of %0d checks failed", errors, checks);
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

  initial begin
    #2ms;
    $display("FAIL tb_regs: timeout");
    $fatal(1, "timeout");
  end

endmodule
