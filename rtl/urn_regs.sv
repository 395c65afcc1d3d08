// =============================================================================
// urn_regs.sv
// APB4 register block, commit and status
// =============================================================================

`include "urn_assert.svh"

module urn_regs
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  logic                                            psel_i,
  input  logic                                            penable_i,
  input  logic                                            pwrite_i,
  input  logic            [           11:0]               paddr_i,
  input  logic            [           31:0]               pwdata_i,
  input  logic            [            3:0]               pstrb_i,
  input  logic            [            2:0]               pprot_i,
  output logic            [           31:0]               prdata_o,
  output logic                                            pready_o,
  output logic                                            pslverr_o,
  input  logic            [     ZONE_W-1:0]               zone_i,
  input  logic                                            rd_gate_i,
  input  logic                                            start_i,
  input  logic                                            sos_i,
  input  urn_event_t                                      events_i,
  input  urn_seq_state_e                                  seq_state_i,
  input  urn_mon_result_t                                 mon_i,
  input  coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] coef_i,
  input  tap_t            [TARGET_TAPS-1:0]               target_i,
  input  ofs_t            [NUM_READERS-1:0]               ofs_i,
  input  logic            [   READER_W-1:0]               home_i,
  input  logic            [   READER_W-1:0]               track_anchor_i,
  input  urn_cap_status_t                                 cap_status_i,
  input  logic            [      CAP_W-1:0]               cap_rdata_i,
  output urn_cap_ctl_t                                    cap_ctl_o,
  output urn_sector_cfg_t                                 sector_cfg_o,
  output logic                                            enable_o,
  output logic                                            zone_ready_o,
  output logic                                            zone_valid_o,
  output logic            [NUM_READERS-1:0]               reader_mask_o,
  output coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef_o,
  output logic                                            irq_o
);

  // ===========================================================================
  // Register map, word addresses
  // ===========================================================================

  localparam int unsigned AW = 10;
  localparam int unsigned WordW = $clog2(ZONE_WORDS);

  localparam logic [AW-1:0] AddrInfo = 10'h000;
  localparam logic [AW-1:0] AddrCtrl = 10'h001;
  localparam logic [AW-1:0] AddrCmd = 10'h002;
  localparam logic [AW-1:0] AddrStatus = 10'h003;
  localparam logic [AW-1:0] AddrSticky = 10'h004;
  localparam logic [AW-1:0] AddrIntStatus = 10'h005;
  localparam logic [AW-1:0] AddrIntEnable = 10'h006;
  localparam logic [AW-1:0] AddrStage = 10'h007;
  localparam logic [AW-1:0] AddrSectorFmt = 10'h008;
  localparam logic [AW-1:0] AddrSyncPat = 10'h009;
  localparam logic [AW-1:0] AddrSyncWindow = 10'h00A;
  localparam logic [AW-1:0] AddrDataLen = 10'h00B;
  localparam logic [AW-1:0] AddrTaCount0 = 10'h010;
  localparam logic [AW-1:0] AddrDropCount = 10'h013;
  localparam logic [AW-1:0] AddrSatCount = 10'h014;
  localparam logic [AW-1:0] AddrMonMse = 10'h018;
  localparam logic [AW-1:0] AddrMonPower = 10'h019;
  localparam logic [AW-1:0] AddrMonSnr = 10'h01A;
  localparam logic [AW-1:0] AddrOffset0 = 10'h01C;
  localparam logic [AW-1:0] AddrCapCtrl = 10'h020;
  localparam logic [AW-1:0] AddrCapStatus = 10'h021;
  localparam logic [AW-1:0] AddrCapAddr = 10'h022;
  localparam logic [AW-1:0] AddrCapData0 = 10'h023;
  localparam logic [AW-1:0] AddrTargetSnap = 10'h1A0;

  // range bases on the upper address bits
  localparam logic [2:0] PresetBase = 3'b010;  // 0x400 to 0x5FF
  localparam logic [4:0] SnapBase = 5'b01100;  // 0x600 to 0x67F

  localparam logic [15:0] MapVersion = 16'd1;

  // command bits
  localparam int unsigned CmdCommit = 0;
  localparam int unsigned CmdSnapshot = 1;
  localparam int unsigned CmdPresetReq = 2;
  localparam int unsigned CmdClear = 3;
  localparam int unsigned CmdDiscard = 4;
  localparam int unsigned CmdCapArm = 5;
  localparam int unsigned CmdCapStop = 6;

  localparam int unsigned CapWords = 5;

  // ===========================================================================
  // APB state
  // ===========================================================================

  typedef enum logic [2:0] {
    APB_IDLE   = 3'd0,
    APB_DECODE = 3'd1,
    APB_RESP   = 3'd2,
    APB_ZREAD  = 3'd3,
    APB_BURST  = 3'd4,
    APB_DROP   = 3'd5
  } apb_state_e;

  apb_state_e          apb_state_q;
  logic       [AW-1:0] addr_q;
  logic                write_q;
  logic       [  31:0] wdata_q;
  logic       [   3:0] strb_q;
  logic                abandon_q;
  logic                abandon;
  logic                burst_done_q;
  logic                pready_q;
  logic                pslverr_q;
  logic       [  31:0] prdata_q;

  logic [AW-1:0] addr;
  logic [  31:0] byte_mask;
  logic          start;
  logic          decode;
  logic          done;
  logic          wr_fire;

  // ===========================================================================
  // Register state
  // ===========================================================================

  urn_glb_cfg_t           shadow_q;
  urn_glb_cfg_t           glb_q;
  logic                   commit_copy_q;
  logic                   preset_pending_q;
  logic                   first_q;
  urn_sector_cfg_t        active_q;
  urn_sector_cfg_t        next_cfg;
  logic            [31:0] coef_data;

  // status and counters
  logic [    EVENT_W-1:0]       event_bits;
  logic [    EVENT_W-1:0]       sticky;
  logic [    EVENT_W-1:0]       int_status;
  logic [    EVENT_W-1:0]       int_enable;
  logic [NUM_READERS-1:0]       dead;
  logic [NUM_READERS-1:0][31:0] ta_count;
  logic [           31:0]       drop_count;
  logic [           31:0]       sat_count;

  // zone table
  logic                           stage_we;
  logic                           discard;
  logic                           burst_start;
  logic                           commit;
  logic                           zone_rd;
  logic                           zone_rd_grant;
  logic                           zone_rd_got_q;
  logic          [          31:0] zone_rd_data;
  logic                           burst_busy;
  logic                           burst_last;
  logic          [    ZONE_W-1:0] stage_zone;
  logic          [ZONE_WORDS-1:0] stage_mask;
  urn_zone_cfg_t                  copy;
  logic          [    ZONE_W-1:0] copy_zone;
  logic                           copy_valid;

  // capture buffer
  urn_cap_cfg_t                  cap_cfg_q;
  logic         [CAP_ADDR_W-1:0] cap_addr_q;
  logic         [   EVENT_W-1:0] cap_events_q;
  logic                          cap_busy;
  logic                          cap_arm;
  logic                          cap_stop;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  logic addr_zone;
  logic addr_preset;
  logic addr_snap;
  logic addr_target_snap;
  logic addr_cap_data;
  logic addr_q_cap_data;
  logic addr_writable;
  logic addr_mapped;
  logic addr_q_preset;

  assign addr_zone        = addr[AW-1];
  assign addr_preset      = (addr[AW-1:7] == PresetBase) && (addr[4:3] != 2'd3);
  assign addr_snap        = (addr[AW-1:5] == SnapBase) && (addr[4:3] != 2'd3);
  assign addr_target_snap = (addr >= AddrTargetSnap) && (addr <= AddrTargetSnap + 10'd2);
  assign addr_q_preset    = (addr_q[AW-1:7] == PresetBase) && (addr_q[4:3] != 2'd3);
  assign addr_cap_data    = (addr >= AddrCapData0) && (addr < AddrCapData0 + AW'(CapWords));
  assign addr_q_cap_data  = (addr_q >= AddrCapData0) && (addr_q < AddrCapData0 + AW'(CapWords));

  // read-write and write-only registers, then read-only ones
  always_comb begin
    case (addr)
      AddrCtrl, AddrCmd, AddrSticky, AddrIntStatus, AddrIntEnable, AddrSectorFmt,
      AddrSyncPat, AddrSyncWindow, AddrDataLen, AddrCapCtrl, AddrCapAddr:
      addr_writable = 1'b1;
      default: addr_writable = addr_preset || addr_zone;
    endcase
    case (addr)
      AddrInfo, AddrStatus, AddrStage, AddrTaCount0, AddrTaCount0 + 10'd1,
      AddrTaCount0 + 10'd2, AddrDropCount, AddrSatCount, AddrMonMse, AddrMonPower,
      AddrMonSnr, AddrOffset0, AddrOffset0 + 10'd1, AddrOffset0 + 10'd2,
      AddrCapStatus:
      addr_mapped = 1'b1;
      default: addr_mapped = addr_writable || addr_snap || addr_target_snap || addr_cap_data;
    endcase
  end

  // ===========================================================================
  // Register images as read
  // ===========================================================================

  logic [31:0] ctrl_image;
  logic [31:0] fmt_image;
  logic [31:0] status_image;
  logic [31:0] cap_ctrl_image;
  logic [31:0] cap_status_image;
  logic [31:0] cap_word;
  logic [31:0] read_data;

  assign ctrl_image = {12'd0, shadow_q.mon_window, 2'd0, shadow_q.freeze, 7'd0, shadow_q.enable};
  assign fmt_image = {
    3'd0, shadow_q.sync_tol, 2'd0, shadow_q.sync_len, 4'd0, shadow_q.preamble_len
  };

  // read gate as the input registers sampled it
  logic rd_gate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gate_q <= 1'b0;
    end else begin
      rd_gate_q <= rd_gate_i;
    end
  end

  assign status_image = {
    track_anchor_i,
    home_i,
    3'd0,
    preset_pending_q,
    3'd0,
    active_q.zone_idx,
    3'd0,
    copy_zone,
    glb_q.enable,
    rd_gate_q,
    copy_valid,
    zone_ready_o,
    1'b0,
    seq_state_i
  };

  assign cap_ctrl_image = {
    8'd0,
    cap_cfg_q.stop_en,
    2'd0,
    cap_cfg_q.stop_sel,
    cap_cfg_q.start_en,
    2'd0,
    cap_cfg_q.start_sel,
    1'b0,
    cap_cfg_q.err_shift,
    2'd0,
    cap_cfg_q.wrap,
    cap_cfg_q.source
  };
  assign cap_status_image = {
    4'd0,
    cap_status_i.count,
    1'b0,
    cap_status_i.oldest,
    cap_status_i.wrapped,
    1'b0,
    cap_status_i.state
  };

  // word of the record read from the capture RAM, the last one padded
  always_comb begin
    logic [CapWords*32-1:0] record;
    record   = (CapWords * 32)'(cap_rdata_i);
    cap_word = '0;
    for (int unsigned w = 0; w < CapWords; w++) begin
      if (addr_q == AddrCapData0 + AW'(w)) begin
        cap_word = record[w*32+:32];
      end
    end
  end

  always_comb begin
    read_data = '0;

    if (addr_preset || addr_snap || addr_target_snap) begin
      read_data = coef_data;
    end else begin
      case (addr)
        AddrInfo:       read_data = {MapVersion, 8'(ZONES), 4'(PRESETS), 4'(NUM_READERS)};
        AddrCtrl:       read_data = ctrl_image;
        AddrStatus:     read_data = status_image;
        AddrSticky:     read_data = 32'(sticky);
        AddrIntStatus:  read_data = 32'(int_status);
        AddrIntEnable:  read_data = 32'(int_enable);
        AddrStage:      read_data = {stage_mask, 11'd0, stage_zone};
        AddrSectorFmt:  read_data = fmt_image;
        AddrSyncPat:    read_data = shadow_q.sync_pattern;
        AddrSyncWindow: read_data = 32'(shadow_q.sync_window);
        AddrDataLen:    read_data = 32'(shadow_q.data_len);
        AddrDropCount:  read_data = drop_count;
        AddrSatCount:   read_data = sat_count;
        AddrMonMse:     read_data = mon_i.mse;
        AddrMonPower:   read_data = mon_i.power;
        AddrMonSnr:     read_data = {16'd0, mon_i.snr_db};
        AddrCapCtrl:    read_data = cap_ctrl_image;
        AddrCapStatus:  read_data = cap_status_image;
        AddrCapAddr:    read_data = 32'(cap_addr_q);
        default: begin
          for (int unsigned r = 0; r < NUM_READERS; r++) begin
            if (addr == AddrTaCount0 + AW'(r)) begin
              read_data = ta_count[r];
            end
            if (addr == AddrOffset0 + AW'(r)) begin
              read_data = 32'($unsigned(ofs_i[r]));
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // APB4 slave
  // ===========================================================================

  // The transfer is registered in its setup cycle and decoded from the copy on
  // the next, so no decode lies behind the bus inputs and later bus changes
  // cannot reach the registers. Read data, ready and error are registered.
  assign addr      = addr_q;
  assign byte_mask = strobe_mask(strb_q);
  assign start     = (apb_state_q == APB_IDLE) && psel_i;
  assign decode    = (apb_state_q == APB_DECODE);
  assign done      = (apb_state_q == APB_RESP) && psel_i && penable_i;

  // A master that lets go in a wait state gets no ready, and its transfer
  // changes nothing unless it is a commit burst already under way.
  assign abandon = abandon_q || !psel_i || !penable_i;
  assign wr_fire = done && write_q && !pslverr_q && !burst_done_q;

  logic start_err;
  logic start_zone_rd;
  logic start_cap_rd;
  logic start_burst;

  // the capture has its RAM while armed or running
  assign cap_busy = (cap_status_i.state == CAP_ARMED) || (cap_status_i.state == CAP_RUNNING);

  always_comb begin
    start_err = !addr_mapped || (addr_cap_data && cap_busy);
    if (write_q) begin
      start_err = !addr_writable
                  || (addr_zone && (strb_q != 4'hF))
                  || (addr_zone && (stage_mask != '0) && (addr[AW-2:WordW] != stage_zone));
    end
  end

  assign start_zone_rd = decode && !write_q && addr_zone;
  assign start_cap_rd = decode && !write_q && addr_cap_data && !cap_busy;
  assign start_burst   = decode && write_q && (addr == AddrCmd) && strb_q[0]
                         && wdata_q[CmdCommit] && !wdata_q[CmdDiscard] && (stage_mask != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q  <= APB_IDLE;
      addr_q       <= '0;
      write_q      <= 1'b0;
      wdata_q      <= '0;
      strb_q       <= '0;
      abandon_q    <= 1'b0;
      burst_done_q <= 1'b0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
    end else begin
      burst_done_q <= (apb_state_q == APB_BURST) && burst_last;
      case (apb_state_q)
        APB_IDLE: begin
          if (start) begin
            apb_state_q <= APB_DECODE;
            addr_q      <= paddr_i[11:2];
            write_q     <= pwrite_i;
            wdata_q     <= pwdata_i;
            strb_q      <= pwrite_i ? pstrb_i : 4'h0;
            abandon_q   <= 1'b0;
          end
        end
        APB_DECODE: begin
          abandon_q <= abandon;
          if (start_zone_rd || start_cap_rd) begin
            apb_state_q <= APB_ZREAD;
          end else if (start_burst) begin
            apb_state_q <= APB_BURST;
          end else if (abandon) begin
            apb_state_q <= APB_DROP;
          end else begin
            apb_state_q <= APB_RESP;
            pready_q    <= 1'b1;
            pslverr_q   <= start_err;
            prdata_q    <= (write_q || start_err) ? '0 : read_data;
          end
        end
        APB_ZREAD: begin
          abandon_q <= abandon;
          if (zone_rd_got_q || addr_q_cap_data) begin
            if (abandon) begin
              apb_state_q <= APB_DROP;
            end else begin
              apb_state_q <= APB_RESP;
              pready_q    <= 1'b1;
              prdata_q    <= addr_q_cap_data ? cap_word : zone_rd_data;
            end
          end
        end
        APB_BURST: begin
          abandon_q <= abandon;
          if (burst_last) begin
            if (abandon) begin
              apb_state_q <= APB_DROP;
            end else begin
              apb_state_q <= APB_RESP;
              pready_q    <= 1'b1;
            end
          end
        end
        APB_RESP: begin
          apb_state_q <= APB_IDLE;
          pready_q    <= 1'b0;
          pslverr_q   <= 1'b0;
          prdata_q    <= '0;
        end
        APB_DROP: begin
          apb_state_q <= APB_IDLE;
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // a table read holds its request until the prefetch leaves the RAM free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_rd_got_q <= 1'b0;
    end else begin
      zone_rd_got_q <= zone_rd_grant;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // ===========================================================================
  // Write strobes
  // ===========================================================================

  logic [       31:0] write_image;
  logic [       31:0] cmd_bits;
  logic               commit_fire;
  logic               snap_fire;
  logic               preset_req_fire;
  logic               clear_fire;
  logic [EVENT_W-1:0] sticky_clear;
  logic [EVENT_W-1:0] int_clear;
  logic               int_enable_we;

  // The command bits of a commit burst act when the burst ends, whatever the
  // master has done meanwhile, so the table is never left without its commit.
  assign write_image     = wdata_q & byte_mask;
  assign cmd_bits        = (burst_done_q || (wr_fire && (addr_q == AddrCmd))) ? write_image : '0;
  assign commit_fire     = cmd_bits[CmdCommit];
  assign snap_fire       = cmd_bits[CmdSnapshot];
  assign preset_req_fire = cmd_bits[CmdPresetReq];
  assign clear_fire      = cmd_bits[CmdClear];
  assign discard         = cmd_bits[CmdDiscard];
  assign cap_arm         = cmd_bits[CmdCapArm];
  assign cap_stop        = cmd_bits[CmdCapStop];
  assign sticky_clear    = (wr_fire && (addr_q == AddrSticky)) ? write_image[EVENT_W-1:0] : '0;
  assign int_clear       = (wr_fire && (addr_q == AddrIntStatus)) ? write_image[EVENT_W-1:0] : '0;
  assign int_enable_we   = wr_fire && (addr_q == AddrIntEnable);

  // merged image of a read-write register
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ===========================================================================
  // Shadow and committed copies
  // ===========================================================================

  logic [31:0] ctrl_write;
  logic [31:0] fmt_write;
  logic [31:0] pattern_write;
  logic [31:0] window_write;
  logic [31:0] length_write;
  logic [31:0] enable_write;
  logic [31:0] preset_write;
  logic        preset_we;
  logic [31:0] cap_ctrl_write;
  logic [31:0] cap_addr_write;

  assign ctrl_write     = merge(ctrl_image, wdata_q, byte_mask);
  assign fmt_write      = merge(fmt_image, wdata_q, byte_mask);
  assign pattern_write  = merge(shadow_q.sync_pattern, wdata_q, byte_mask);
  assign window_write   = merge(32'(shadow_q.sync_window), wdata_q, byte_mask);
  assign length_write   = merge(32'(shadow_q.data_len), wdata_q, byte_mask);
  assign enable_write   = merge(32'(int_enable), wdata_q, byte_mask);
  assign cap_ctrl_write = merge(cap_ctrl_image, wdata_q, byte_mask);
  assign cap_addr_write = merge(32'(cap_addr_q), wdata_q, byte_mask);
  assign preset_write   = merge(read_data, wdata_q, byte_mask);
  assign preset_we      = wr_fire && addr_q_preset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (wr_fire) begin
      case (addr_q)
        AddrCtrl: begin
          shadow_q.enable     <= ctrl_write[0];
          shadow_q.freeze     <= ctrl_write[13:8];
          shadow_q.mon_window <= ctrl_write[19:16];
        end
        AddrSectorFmt: begin
          shadow_q.preamble_len <= fmt_write[11:0];
          shadow_q.sync_len     <= fmt_write[21:16];
          shadow_q.sync_tol     <= fmt_write[28:24];
        end
        AddrSyncPat:    shadow_q.sync_pattern <= pattern_write;
        AddrSyncWindow: shadow_q.sync_window <= window_write[11:0];
        AddrDataLen:    shadow_q.data_len <= length_write[19:0];
        default:        ;
      endcase
    end
  end

  // capture registers act at once, CAP_CTRL is taken by the next arm
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_cfg_q  <= '0;
      cap_addr_q <= '0;
    end else if (wr_fire) begin
      if (addr_q == AddrCapCtrl) begin
        cap_cfg_q.source    <= cap_ctrl_write[0];
        cap_cfg_q.wrap      <= cap_ctrl_write[1];
        cap_cfg_q.err_shift <= cap_ctrl_write[6:4];
        cap_cfg_q.start_sel <= cap_ctrl_write[12:8];
        cap_cfg_q.start_en  <= cap_ctrl_write[15];
        cap_cfg_q.stop_sel  <= cap_ctrl_write[20:16];
        cap_cfg_q.stop_en   <= cap_ctrl_write[23];
      end
      if (addr_q == AddrCapAddr) begin
        cap_addr_q <= cap_addr_write[CAP_ADDR_W-1:0];
      end
    end
  end

  // The committed copy follows the commit by one cycle, so a sector start
  // decided with the old zone copy ready still takes the old registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_copy_q <= 1'b0;
      glb_q         <= '0;
    end else begin
      commit_copy_q <= commit_fire;
      if (commit_copy_q) begin
        glb_q <= shadow_q;
      end
    end
  end

  assign enable_o = glb_q.enable;

  // ===========================================================================
  // Zone table
  // ===========================================================================

  assign stage_we = wr_fire && addr_q[AW-1];
  assign burst_start = start_burst;
  assign commit = commit_fire;
  assign zone_rd     = start_zone_rd
                       || ((apb_state_q == APB_ZREAD) && !addr_q_cap_data && !zone_rd_got_q);

  urn_zone #(
    .NUM_READERS(NUM_READERS)
  ) u_zone (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .zone_i          (zone_i),
    .stage_we_i      (stage_we),
    .stage_zone_i    (addr_q[AW-2:WordW]),
    .stage_word_i    (addr_q[WordW-1:0]),
    .stage_data_i    (wdata_q),
    .discard_i       (discard),
    .burst_start_i   (burst_start),
    .commit_i        (commit),
    .apb_rd_i        (zone_rd),
    .apb_rd_zone_i   (addr[AW-2:WordW]),
    .apb_rd_word_i   (addr[WordW-1:0]),
    .apb_rd_grant_o  (zone_rd_grant),
    .apb_rd_data_o   (zone_rd_data),
    .burst_busy_o    (burst_busy),
    .burst_last_o    (burst_last),
    .stage_zone_o    (stage_zone),
    .stage_mask_o    (stage_mask),
    .copy_o          (copy),
    .copy_zone_o     (copy_zone),
    .copy_valid_o    (copy_valid),
    .copy_committed_o(zone_valid_o),
    .zone_ready_o    (zone_ready_o)
  );

  // ===========================================================================
  // Active configuration
  // ===========================================================================

  logic first_d;
  logic preset_pending_d;

  assign first_d          = !glb_q.enable || (first_q && !sos_i);
  assign preset_pending_d = preset_req_fire || (preset_pending_q && !sos_i);

  // The active copy loads on the cycle the input stage decides the start, one
  // cycle ahead of sos_i, so sector_cfg_o leaves a register together with the
  // marker. The copy, the committed registers and the flags that feed it
  // cannot change across that edge, because a decided start needs a ready copy
  // and a commit invalidates the copy on its completion cycle.
  always_comb begin
    next_cfg             = '0;
    next_cfg.zone        = copy;
    next_cfg.glb         = glb_q;
    next_cfg.zone_idx    = copy_zone;
    next_cfg.load_preset = first_d || preset_pending_d || (copy_zone != active_q.zone_idx);
  end

  assign sector_cfg_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= '0;
      first_q          <= 1'b1;
      preset_pending_q <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= next_cfg;
      end
      first_q          <= first_d;
      preset_pending_q <= preset_pending_d;
    end
  end

  assign reader_mask_o = sector_cfg_o.zone.reader_en[NUM_READERS-1:0] & ~dead;

  // ===========================================================================
  // Preset bank and coefficient snapshot
  // ===========================================================================

  urn_regs_coef #(
    .NUM_READERS(NUM_READERS)
  ) u_coef (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_i         (preset_we),
    .wr_word_i    (addr_q[6:0]),
    .wr_data_i    (preset_write),
    .commit_i     (commit_copy_q),
    .snap_i       (snap_fire),
    .coef_i       (coef_i),
    .target_i     (target_i),
    .sos_i        (sos_i),
    .preset_sel_i (copy.preset_sel),
    .rd_preset_i  (addr_preset),
    .rd_snap_i    (addr_snap),
    .rd_target_i  (addr_target_snap),
    .rd_word_i    (addr[6:0]),
    .rd_data_o    (coef_data),
    .preset_coef_o(preset_coef_o)
  );

  // ===========================================================================
  // Status, interrupts and counters
  // ===========================================================================

  urn_regs_event #(
    .NUM_READERS(NUM_READERS)
  ) u_event (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .events_i       (events_i),
    .mon_valid_i    (mon_i.valid),
    .sticky_clear_i (sticky_clear),
    .int_clear_i    (int_clear),
    .int_enable_we_i(int_enable_we),
    .int_enable_i   (enable_write[EVENT_W-1:0]),
    .count_clear_i  (clear_fire),
    .events_o       (event_bits),
    .sticky_o       (sticky),
    .int_status_o   (int_status),
    .int_enable_o   (int_enable),
    .dead_o         (dead),
    .ta_count_o     (ta_count),
    .drop_count_o   (drop_count),
    .sat_count_o    (sat_count),
    .irq_o          (irq_o)
  );

  // ===========================================================================
  // Capture control
  // ===========================================================================

  // Events reach the capture a cycle late, together with the beat of their cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_events_q <= '0;
    end else begin
      cap_events_q <= event_bits;
    end
  end

  always_comb begin
    cap_ctl_o         = '0;
    cap_ctl_o.cfg     = cap_cfg_q;
    cap_ctl_o.arm     = cap_arm;
    cap_ctl_o.stop    = cap_stop;
    cap_ctl_o.events  = cap_events_q;
    cap_ctl_o.rd      = start_cap_rd;
    cap_ctl_o.rd_addr = cap_addr_q;
  end

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], burst_busy, ctrl_write[31:20], ctrl_write[15:14],
                          ctrl_write[7:1], fmt_write[31:29], fmt_write[23:22], fmt_write[15:12],
                          window_write[31:12], length_write[31:20], enable_write[31:EVENT_W],
                          write_image[31:7],
                          cap_ctrl_write[31:24], cap_ctrl_write[22:21], cap_ctrl_write[14:13],
                          cap_ctrl_write[7], cap_ctrl_write[3:2], cap_addr_write[31:CAP_ADDR_W]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(ready_after_access, pready_o |-> $past(psel_i && penable_i))
  `URN_ASSERT(error_with_ready, pslverr_o |-> pready_o)
  `URN_ASSERT(burst_ends_in_commit, (apb_state_q == APB_BURST) && burst_last |=> commit_fire)
  `URN_ASSERT(drop_without_ready, apb_state_q == APB_DROP |-> !pready_o)
  `URN_ASSERT_IMPLY(burst_in_burst_state, burst_busy, apb_state_q == APB_BURST)
  `URN_ASSERT(commit_after_burst, commit_fire |-> !burst_busy)
  `URN_ASSERT(start_with_copy, start_i |-> zone_ready_o && zone_valid_o && glb_q.enable)
  `URN_ASSERT(cap_read_when_free, cap_ctl_o.rd |-> !cap_busy && !cap_arm)
  `URN_ASSERT(start_then_sos, start_i |=> sos_i)
  `URN_ASSERT(sos_after_start, sos_i |-> $past(start_i))
  `URN_ASSERT(start_copy_stable, start_i |=> $stable(copy) && $stable(copy_zone) && $stable(glb_q))
  `URN_ASSERT(cfg_holds, !sos_i |-> $stable(sector_cfg_o))
  `URN_ASSERT_KNOWN(pready_known, pready_o)
  `URN_COVER(commit_in_start, commit_fire && sos_i)
  `URN_ASSERT(anchors_in_range,
              home_i < (READER_W)'(NUM_READERS) && track_anchor_i < (READER_W)'(NUM_READERS))

endmodule
