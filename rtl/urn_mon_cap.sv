// =============================================================================
// urn_mon_cap.sv
// Capture buffer of input or output beats
// =============================================================================

`include "urn_assert.svh"

module urn_mon_cap
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  urn_adc_beat_t   [NUM_READERS-1:0] adc_i,
  input  logic                              rd_gate_i,
  input  logic                              servo_gate_i,
  input  urn_err_beat_t                     err_i,
  input  urn_deep_dec_t                     deep_i,
  input  urn_cap_ctl_t                      ctl_i,
  output urn_cap_status_t                   status_o,
  output logic            [      CAP_W-1:0] rdata_o
);

  // input record
  localparam int unsigned ReaderW = $bits(urn_adc_beat_t);
  localparam int unsigned GateBase = MAX_READERS * ReaderW;

  // output record
  localparam int unsigned SampleW = 10;
  localparam int unsigned ErrW = 6;
  localparam int unsigned ErrBase = LANES * SampleW;
  localparam int unsigned DecBase = ErrBase + LANES * ErrW;
  localparam int unsigned EraseBase = DecBase + LANES;
  localparam int unsigned CtlBase = EraseBase + LANES;
  localparam int unsigned CtlW = $bits(urn_baud_ctl_t);

  localparam err_sample_t ErrMax = err_sample_t'((1 << (ErrW - 1)) - 1);
  localparam err_sample_t ErrMin = -err_sample_t'(1 << (ErrW - 1));

  localparam logic [CAP_ADDR_W:0] Full = (CAP_ADDR_W + 1)'(CAP_DEPTH);

  // ===========================================================================
  // Records
  // ===========================================================================

  logic                      rd_gate_q;
  logic                      servo_gate_q;
  logic          [LANES-1:0] deep_bits_q;
  urn_baud_ctl_t             deep_ctl_q;

  // gates and decisions of the beat at the capture points
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gate_q    <= 1'b0;
      servo_gate_q <= 1'b0;
      deep_bits_q  <= '0;
      deep_ctl_q   <= '0;
    end else begin
      rd_gate_q    <= rd_gate_i;
      servo_gate_q <= servo_gate_i;
      deep_bits_q  <= deep_i.bits;
      deep_ctl_q   <= deep_i.ctl;
    end
  end

  urn_cap_cfg_t             cfg_q;
  urn_cap_cfg_t             cfg;
  logic         [CAP_W-1:0] in_rec;
  logic         [CAP_W-1:0] out_rec;
  logic         [CAP_W-1:0] rec_q;

  // an arm takes the new source on its own cycle
  assign cfg = ctl_i.arm ? ctl_i.cfg : cfg_q;

  always_comb begin
    in_rec = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      in_rec[r*ReaderW+:ReaderW] = adc_i[r];
    end
    in_rec[GateBase]     = rd_gate_q;
    in_rec[GateBase + 1] = servo_gate_q;
  end

  // error shifted and saturated to six bits
  err_sample_t [LANES-1:0] err_shifted;
  err_sample_t [LANES-1:0] err_clipped;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      err_shifted[k] = err_i.err[k] >>> cfg.err_shift;
      err_clipped[k] = err_shifted[k];
      if (err_shifted[k] > ErrMax) begin
        err_clipped[k] = ErrMax;
      end else if (err_shifted[k] < ErrMin) begin
        err_clipped[k] = ErrMin;
      end
    end
  end

  always_comb begin
    out_rec = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (cnt_t'(k) < err_i.ctl.n) begin
        out_rec[k*SampleW+:SampleW]     = $unsigned(err_i.sample[k][COMB_W-1-:SampleW]);
        out_rec[ErrBase + k*ErrW+:ErrW] = $unsigned(err_clipped[k][ErrW-1:0]);
        out_rec[DecBase + k]            = deep_bits_q[k];
        out_rec[EraseBase + k]          = err_i.erase[k];
      end
    end
    out_rec[CtlBase+:CtlW] = err_i.ctl;
  end

  urn_cap_state_e state_q;
  logic           rec_en;

  // the record register holds still while nothing can be written
  assign rec_en = ctl_i.arm || (state_q == CAP_ARMED) || (state_q == CAP_RUNNING);

  always_ff @(posedge clk_i) begin
    if (rec_en) begin
      rec_q <= cfg.source ? out_rec : in_rec;
    end
  end

  // ===========================================================================
  // Capture control
  // ===========================================================================

  urn_cap_state_e                  state_d;
  logic           [CAP_ADDR_W-1:0] addr_q;
  logic           [CAP_ADDR_W-1:0] addr_d;
  logic           [  CAP_ADDR_W:0] count_q;
  logic           [  CAP_ADDR_W:0] count_d;
  logic                            wrapped_q;
  logic                            wrapped_d;
  logic                            write;
  logic                            start_hit;
  logic                            stop_hit;
  logic           [          31:0] events;

  assign events    = 32'(ctl_i.events);
  assign start_hit = !cfg_q.start_en || events[cfg_q.start_sel];
  assign stop_hit  = cfg_q.stop_en && events[cfg_q.stop_sel];

  always_comb begin
    state_d   = state_q;
    addr_d    = addr_q;
    count_d   = count_q;
    wrapped_d = wrapped_q;
    write     = 1'b0;

    if (ctl_i.arm) begin
      state_d   = CAP_ARMED;
      addr_d    = '0;
      count_d   = '0;
      wrapped_d = 1'b0;
    end else if (state_q == CAP_ARMED) begin
      // a stop keeps the beat of a start on the cycle before it
      if (start_hit) begin
        state_d = ctl_i.stop ? CAP_STOPPED : CAP_RUNNING;
        write   = 1'b1;
      end else if (ctl_i.stop) begin
        state_d = CAP_STOPPED;
      end
    end else if (state_q == CAP_RUNNING) begin
      write = 1'b1;
      if (ctl_i.stop || stop_hit || (!cfg_q.wrap && (count_q == Full - 1'b1))) begin
        state_d = CAP_STOPPED;
      end
    end

    // the beat before this cycle goes to the next address
    if (write) begin
      addr_d = addr_q + 1'b1;
      if (count_q == Full) begin
        wrapped_d = 1'b1;
      end else begin
        count_d = count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CAP_IDLE;
      addr_q    <= '0;
      count_q   <= '0;
      wrapped_q <= 1'b0;
      cfg_q     <= '0;
    end else begin
      state_q   <= state_d;
      addr_q    <= addr_d;
      count_q   <= count_d;
      wrapped_q <= wrapped_d;
      cfg_q     <= cfg;
    end
  end

  // oldest entry registered from the next address
  logic [CAP_ADDR_W-1:0] oldest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q <= '0;
    end else begin
      oldest_q <= wrapped_d ? addr_d : '0;
    end
  end

  assign status_o.state   = state_q;
  assign status_o.wrapped = wrapped_q;
  assign status_o.count   = count_q;
  assign status_o.oldest  = oldest_q;

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================

  // The capture has the RAM. The register block reads only in IDLE and STOPPED.
  logic                  ram_req;
  logic [CAP_ADDR_W-1:0] ram_addr;

  assign ram_req  = write || ctl_i.rd;
  assign ram_addr = write ? addr_q : ctl_i.rd_addr;

  urn_ram_1p #(
    .DEPTH(CAP_DEPTH),
    .WIDTH(CAP_W)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (write),
    .addr_i (ram_addr),
    .wdata_i(rec_q),
    .rdata_o(rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(read_when_free,
              ctl_i.rd |-> !write && (state_q == CAP_IDLE || state_q == CAP_STOPPED))
  `URN_ASSERT(count_bound, count_q <= Full)
  `URN_ASSERT(wrapped_full, wrapped_q |-> (count_q == Full) && cfg_q.wrap)
  `URN_ASSERT(oldest_follows_addr, oldest_q == (wrapped_q ? addr_q : '0))
  `URN_ASSERT(addr_follows_count, !wrapped_q |-> addr_q == count_q[CAP_ADDR_W-1:0])
  `URN_ASSERT(idle_empty, state_q == CAP_IDLE |-> count_q == '0)
  `URN_ASSERT(running_not_empty, state_q == CAP_RUNNING |-> count_q != '0)
  `URN_ASSERT(
    stop_keeps_start,
    state_q == CAP_ARMED && ctl_i.stop && !ctl_i.arm && start_hit |=> state_q == CAP_STOPPED && count_q == 1)
  `URN_ASSERT(stop_without_wrap, !cfg_q.wrap && state_q == CAP_RUNNING |-> count_q < Full)
  `URN_ASSERT(arm_restarts, ctl_i.arm |=> state_q == CAP_ARMED && count_q == '0)
  `URN_ASSERT(decisions_meet_error, err_i.ctl == deep_ctl_q)
  `URN_ASSERT_KNOWN(state_known, state_q)
  `URN_COVER(wrap_then_stop, wrapped_q && state_q == CAP_RUNNING && stop_hit)
  `URN_COVER(stop_in_armed, state_q == CAP_ARMED && ctl_i.stop && start_hit)

  logic unused_deep;
  assign unused_deep = ^{deep_i.erase};

endmodule
