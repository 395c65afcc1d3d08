// =============================================================================
// urn_regs_event.sv
// Status bits, interrupt and event counters
// =============================================================================

`include "urn_assert.svh"

module urn_regs_event
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  urn_event_t                         events_i,
  input  logic                               mon_valid_i,
  input  logic       [    EVENT_W-1:0]       sticky_clear_i,
  input  logic       [    EVENT_W-1:0]       int_clear_i,
  input  logic                               int_enable_we_i,
  input  logic       [    EVENT_W-1:0]       int_enable_i,
  input  logic                               count_clear_i,
  output logic       [    EVENT_W-1:0]       events_o,
  output logic       [    EVENT_W-1:0]       sticky_o,
  output logic       [    EVENT_W-1:0]       int_status_o,
  output logic       [    EVENT_W-1:0]       int_enable_o,
  output logic       [NUM_READERS-1:0]       dead_o,
  output logic       [NUM_READERS-1:0][31:0] ta_count_o,
  output logic       [           31:0]       drop_count_o,
  output logic       [           31:0]       sat_count_o,
  output logic                               irq_o
);

  // ===========================================================================
  // Bit positions of STICKY and INT_STATUS
  // ===========================================================================

  localparam int unsigned EvStart = 0;
  localparam int unsigned EvSync = 1;
  localparam int unsigned EvDone = 2;
  localparam int unsigned EvMon = 3;
  localparam int unsigned EvAbort = 4;
  localparam int unsigned EvServo = 5;
  localparam int unsigned EvNoSync = 6;
  localparam int unsigned EvOverflow = 7;
  localparam int unsigned EvZoneLate = 8;
  localparam int unsigned EvTargetSat = 9;
  localparam int unsigned EvCombSat = 10;
  localparam int unsigned EvZoneInvalid = 11;
  localparam int unsigned EvCoefSat = 12;
  localparam int unsigned EvPeriodHeld = 15;
  localparam int unsigned EvDead = 16;
  localparam int unsigned EvPhaseUnqual = 19;
  localparam int unsigned EvTa = 20;
  localparam int unsigned EvOfsLimit = 23;
  localparam int unsigned EvNoLoad = 24;
  localparam int unsigned EvSlip = 25;
  localparam int unsigned EvW = 26;

  localparam logic [NUM_READERS-1:0] AllReaders = '1;
  localparam logic [EvW-1:0] ReaderBits = EvW'(AllReaders);
  localparam logic [EvW-1:0] IntMask    = (ReaderBits << EvTa) | (ReaderBits << EvDead)
                                          | (ReaderBits << EvCoefSat) | EvW'(12'hFFF)
                                          | (EvW'(1'b1) << EvOfsLimit)
                                          | (EvW'(1'b1) << EvPeriodHeld)
                                          | (EvW'(1'b1) << EvPhaseUnqual)
                                          | (EvW'(1'b1) << EvNoLoad)
                                          | (EvW'(1'b1) << EvSlip);
  localparam logic [EvW-1:0] StickyMask = IntMask & ~EvW'(4'hF);

  localparam int unsigned TaCountW = 16;
  localparam int unsigned CountW = 32;

  // ===========================================================================
  // Event bits
  // ===========================================================================

  logic [EvW-1:0] event_bits;

  always_comb begin
    event_bits                         = '0;
    event_bits[EvStart]                = events_i.sector_start;
    event_bits[EvSync]                 = events_i.sync_found;
    event_bits[EvDone]                 = events_i.sector_done;
    event_bits[EvMon]                  = mon_valid_i;
    event_bits[EvAbort]                = events_i.aborted;
    event_bits[EvServo]                = events_i.servo;
    event_bits[EvNoSync]               = events_i.no_sync;
    event_bits[EvOverflow]             = events_i.overflow;
    event_bits[EvZoneLate]             = events_i.zone_late;
    event_bits[EvTargetSat]            = events_i.target_sat;
    event_bits[EvCombSat]              = events_i.comb_sat;
    event_bits[EvZoneInvalid]          = events_i.zone_invalid;
    event_bits[EvCoefSat+:NUM_READERS] = events_i.coef_sat[NUM_READERS-1:0];
    event_bits[EvDead+:NUM_READERS]    = events_i.dead[NUM_READERS-1:0];
    event_bits[EvTa+:NUM_READERS]      = events_i.ta_start[NUM_READERS-1:0];
    event_bits[EvOfsLimit]             = events_i.ofs_limit;
    event_bits[EvPeriodHeld]           = events_i.period_held;
    event_bits[EvPhaseUnqual]          = events_i.phase_unqual;
    event_bits[EvNoLoad]               = events_i.no_load;
    event_bits[EvSlip]                 = events_i.slip;
  end

  assign events_o = event_bits;

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================

  logic [EvW-1:0] sticky_q;
  logic [EvW-1:0] int_status_q;
  logic [EvW-1:0] int_enable_q;
  logic           irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_enable_q <= '0;
    end else if (int_enable_we_i) begin
      int_enable_q <= int_enable_i & IntMask;
    end
  end

  // an event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q     <= '0;
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      sticky_q     <= ((sticky_q & ~sticky_clear_i) | event_bits) & StickyMask;
      int_status_q <= ((int_status_q & ~int_clear_i) | event_bits) & IntMask;
      irq_q        <= |(int_status_q & int_enable_q);
    end
  end

  assign sticky_o     = sticky_q;
  assign int_status_o = int_status_q;
  assign int_enable_o = int_enable_q;
  assign dead_o       = sticky_q[EvDead+:NUM_READERS];
  assign irq_o        = irq_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [TaCountW-1:0] ta_count_q   [NUM_READERS];
  logic [  CountW-1:0] drop_count_q;
  logic [  CountW-1:0] sat_count_q;

  // Saturating counters, where an event in the cycle of a clear counts one.
  // The clear comes from the bus late in the cycle, so it only chooses
  // between the counted and the restarted value.
  function automatic logic [CountW-1:0] count_up(input logic [CountW-1:0] count, input logic clear,
                                                 input logic inc, input logic [CountW-1:0] limit);
    logic [CountW-1:0] kept;
    logic [CountW-1:0] fresh;
    kept  = (inc && (count != limit)) ? count + 1'b1 : count;
    fresh = (inc && (limit != '0)) ? CountW'(1'b1) : '0;
    return clear ? fresh : kept;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_count_q   <= '{default: '0};
      drop_count_q <= '0;
      sat_count_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        ta_count_q[r] <= TaCountW'(count_up(CountW'(ta_count_q[r]), count_clear_i,
                                            events_i.ta_start[r], CountW'({TaCountW{1'b1}})));
      end
      drop_count_q <= count_up(drop_count_q, count_clear_i, events_i.drop, '1);
      sat_count_q  <= count_up(sat_count_q, count_clear_i, events_i.comb_sat, '1);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      ta_count_o[r] = 32'(ta_count_q[r]);
    end
  end

  assign drop_count_o = drop_count_q;
  assign sat_count_o  = sat_count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(event_width, EvW == EVENT_W)
  `URN_ASSERT_KNOWN(irq_known, irq_o)
  `URN_COVER(clear_meets_event, |(sticky_clear_i & event_bits))
  `URN_ASSERT_IMPLY(ofs_limit_sticks, events_i.ofs_limit, ##1 sticky_q[EvOfsLimit])
  `URN_ASSERT(enable_in_mask, (int_enable_q & ~IntMask) == '0)

endmodule
