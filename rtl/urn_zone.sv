// =============================================================================
// urn_zone.sv
// Zone table RAM, staging buffer and prefetch
// =============================================================================

`include "urn_assert.svh"

module urn_zone
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned NUM_READERS = 3,
  localparam int unsigned WORD_W      = $clog2(ZONE_WORDS)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic          [    ZONE_W-1:0] zone_i,
  input  logic                           stage_we_i,
  input  logic          [    ZONE_W-1:0] stage_zone_i,
  input  logic          [    WORD_W-1:0] stage_word_i,
  input  logic          [          31:0] stage_data_i,
  input  logic                           discard_i,
  input  logic                           burst_start_i,
  input  logic                           commit_i,
  input  logic                           apb_rd_i,
  input  logic          [    ZONE_W-1:0] apb_rd_zone_i,
  input  logic          [    WORD_W-1:0] apb_rd_word_i,
  output logic                           apb_rd_grant_o,
  output logic          [          31:0] apb_rd_data_o,
  output logic                           burst_busy_o,
  output logic                           burst_last_o,
  output logic          [    ZONE_W-1:0] stage_zone_o,
  output logic          [ZONE_WORDS-1:0] stage_mask_o,
  output urn_zone_cfg_t                  copy_o,
  output logic          [    ZONE_W-1:0] copy_zone_o,
  output logic                           copy_valid_o,
  output logic                           copy_committed_o,
  output logic                           zone_ready_o
);

  localparam int unsigned AddrW = ZONE_W + WORD_W;

  // ===========================================================================
  // Stored bits of each entry word
  // ===========================================================================

  // Fields of an absent reader are not stored, so they read as zero.
  function automatic logic [31:0] word_mask(input logic [WORD_W-1:0] word);
    logic [31:0] mask;
    case (word)
      4'd0:    mask = 32'h00FF_FFFF;
      4'd1:    mask = 32'h00FF_FFFF;
      4'd2:    mask = 32'h0FFF_0FFF;
      4'd3:    mask = (NUM_READERS > 2) ? 32'h7307_0FFF : 32'h7303_0000;
      4'd4:    mask = (NUM_READERS > 2) ? 32'h3F1F_1F1F : 32'h0F00_1F1F;
      4'd5:    mask = 32'h03FF_03FF;
      4'd6:    mask = 32'h03FF_03FF;
      4'd7:    mask = 32'h0000_03FF;
      4'd8:    mask = 32'h00FF_0FFF;
      4'd9:    mask = 32'h00FF_0FFF;
      4'd10:   mask = (NUM_READERS > 2) ? 32'h00FF_FFFF : 32'h0000_FFFF;
      4'd11:   mask = 32'hFF0F_03FF;
      4'd12:   mask = 32'h0FFF_0FFF;
      4'd13:   mask = 32'h0FFF_00FF;
      4'd14:   mask = 32'h0FFF_0FFF;
      4'd15:   mask = 32'hFFFF_1F1F;
      default: mask = 32'h0000_0000;
    endcase
    return mask;
  endfunction

  // ===========================================================================
  // Staging buffer
  // ===========================================================================

  logic [          31:0] stage_data_q [ZONE_WORDS];
  logic [ZONE_WORDS-1:0] stage_mask_q;
  logic [    ZONE_W-1:0] stage_zone_q;

  always_ff @(posedge clk_i) begin
    if (stage_we_i) begin
      stage_data_q[stage_word_i] <= stage_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_mask_q <= '0;
      stage_zone_q <= '0;
    end else if (commit_i || discard_i) begin
      stage_mask_q <= '0;
    end else if (stage_we_i) begin
      stage_mask_q[stage_word_i] <= 1'b1;
      stage_zone_q               <= stage_zone_i;
    end
  end

  assign stage_zone_o = stage_zone_q;
  assign stage_mask_o = stage_mask_q;

  // ===========================================================================
  // Commit burst
  // ===========================================================================

  logic              burst_q;
  logic [WORD_W-1:0] burst_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q      <= 1'b0;
      burst_word_q <= '0;
    end else if (burst_start_i) begin
      burst_q      <= 1'b1;
      burst_word_q <= '0;
    end else if (burst_q) begin
      burst_q      <= (burst_word_q != WORD_W'(ZONE_WORDS - 1));
      burst_word_q <= burst_word_q + 1'b1;
    end
  end

  // last word of the burst, registered from the word before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_last_o <= 1'b0;
    end else begin
      burst_last_o <= !burst_start_i && burst_q && (burst_word_q == WORD_W'(ZONE_WORDS - 2));
    end
  end

  assign burst_busy_o = burst_q;

  // ===========================================================================
  // Entries committed since reset
  // ===========================================================================

  // The RAM keeps its contents through a reset, the flags do not.
  logic [ZONES-1:0] committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (commit_i && !discard_i && (stage_mask_q != '0)) begin
      committed_q[stage_zone_q] <= 1'b1;
    end
  end

  // ===========================================================================
  // Prefetch control
  // ===========================================================================

  logic              fill_busy_q;
  logic [  WORD_W:0] req_word_q;
  logic              fill_pend_q;
  logic [WORD_W-1:0] fill_word_q;
  logic              copy_valid_q;
  logic              copy_committed_q;
  logic [ZONE_W-1:0] tag_q;
  logic              restart;
  logic              fill_rd;
  logic              fill_last;

  // stale copy, new zone or new table contents
  assign restart = commit_i || (zone_i != tag_q) || (!copy_valid_q && !fill_busy_q);

  // Burst first, then the prefetch, then APB. An APB read waits for a free
  // cycle, so the prefetch timing never depends on bus traffic.
  assign fill_rd        = fill_busy_q && !req_word_q[WORD_W] && !burst_q && !restart;
  assign apb_rd_grant_o = apb_rd_i && !fill_rd && !burst_q;
  assign fill_last      = fill_pend_q && (fill_word_q == WORD_W'(ZONE_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q      <= 1'b0;
      req_word_q       <= '0;
      fill_pend_q      <= 1'b0;
      fill_word_q      <= '0;
      copy_valid_q     <= 1'b0;
      copy_committed_q <= 1'b0;
      tag_q            <= '0;
    end else if (restart) begin
      fill_busy_q  <= 1'b1;
      req_word_q   <= '0;
      fill_pend_q  <= 1'b0;
      copy_valid_q <= 1'b0;
      tag_q        <= zone_i;
    end else begin
      fill_pend_q <= fill_rd;
      if (fill_rd) begin
        req_word_q  <= req_word_q + 1'b1;
        fill_word_q <= req_word_q[WORD_W-1:0];
      end
      if (fill_last) begin
        fill_busy_q      <= 1'b0;
        copy_valid_q     <= 1'b1;
        copy_committed_q <= committed_q[tag_q];
      end
    end
  end

  assign copy_zone_o      = tag_q;
  assign copy_valid_o     = copy_valid_q;
  assign copy_committed_o = copy_committed_q;
  assign zone_ready_o     = copy_valid_q && (tag_q == zone_i);

  // ===========================================================================
  // Table RAM
  // ===========================================================================

  logic              ram_req;
  logic              ram_we;
  logic [ AddrW-1:0] ram_addr;
  logic [      31:0] ram_wdata;
  logic [      31:0] ram_rdata;
  logic              apb_pend_q;
  logic [WORD_W-1:0] apb_word_q;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {zone_i, req_word_q[WORD_W-1:0]};
    ram_wdata = stage_data_q[burst_word_q];
    if (burst_q) begin
      ram_req  = stage_mask_q[burst_word_q];
      ram_we   = 1'b1;
      ram_addr = {stage_zone_q, burst_word_q};
    end else if (fill_rd) begin
      ram_req  = 1'b1;
      ram_addr = {tag_q, req_word_q[WORD_W-1:0]};
    end else if (apb_rd_i) begin
      ram_req  = 1'b1;
      ram_addr = {apb_rd_zone_i, apb_rd_word_i};
    end
  end

  urn_ram_1p #(
    .DEPTH(ZONES * ZONE_WORDS),
    .WIDTH(32)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_pend_q <= 1'b0;
      apb_word_q <= '0;
    end else begin
      apb_pend_q <= apb_rd_grant_o;
      apb_word_q <= apb_rd_word_i;
    end
  end

  assign apb_rd_data_o = ram_rdata & word_mask(apb_word_q);

  // ===========================================================================
  // Next-sector copy
  // ===========================================================================

  logic [31:0] fill_data;

  assign fill_data = ram_rdata & word_mask(fill_word_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_o <= '0;
    end else if (fill_pend_q) begin
      case (fill_word_q)
        4'd0:    copy_o.period <= fill_data[23:0];
        4'd1:    copy_o.rate <= fill_data[23:0];
        4'd2: begin
          copy_o.delay[0] <= fill_data[11:0];
          copy_o.delay[1] <= fill_data[27:16];
        end
        4'd3: begin
          copy_o.delay[2]   <= fill_data[11:0];
          copy_o.reader_en  <= fill_data[18:16];
          copy_o.preset_sel <= fill_data[25:24];
          copy_o.target_len <= fill_data[30:28];
        end
        4'd4: begin
          copy_o.fir_taps[0] <= fill_data[4:0];
          copy_o.fir_taps[1] <= fill_data[12:8];
          copy_o.fir_taps[2] <= fill_data[20:16];
          copy_o.reader_rank <= fill_data[29:24];
        end
        4'd5: begin
          copy_o.target[0] <= tap_t'(fill_data[9:0]);
          copy_o.target[1] <= tap_t'(fill_data[25:16]);
        end
        4'd6: begin
          copy_o.target[2] <= tap_t'(fill_data[9:0]);
          copy_o.target[3] <= tap_t'(fill_data[25:16]);
        end
        4'd7:    copy_o.target[4] <= tap_t'(fill_data[9:0]);
        4'd8: begin
          copy_o.coef_mu   <= fill_data[3:0];
          copy_o.target_mu <= fill_data[7:4];
          copy_o.align_mu  <= fill_data[11:8];
          copy_o.timing_kp <= fill_data[19:16];
          copy_o.timing_ki <= fill_data[23:20];
        end
        4'd9: begin
          copy_o.dc_mu       <= fill_data[3:0];
          copy_o.gain_mu_acq <= fill_data[7:4];
          copy_o.gain_mu_trk <= fill_data[11:8];
          copy_o.gain_target <= fill_data[23:16];
        end
        4'd10: begin
          copy_o.asym[0] <= fill_data[7:0];
          copy_o.asym[1] <= fill_data[15:8];
          copy_o.asym[2] <= fill_data[23:16];
        end
        4'd11: begin
          copy_o.ta_sum_thr <= fill_data[9:0];
          copy_o.ta_ovl_thr <= fill_data[19:16];
          copy_o.ta_hang    <= fill_data[31:24];
        end
        4'd12: begin
          copy_o.ta_max  <= fill_data[11:0];
          copy_o.ta_dead <= fill_data[27:16];
        end
        4'd13: begin
          copy_o.dead_level <= fill_data[7:0];
          copy_o.dead_beats <= fill_data[27:16];
        end
        4'd14: begin
          copy_o.corr_thr   <= fill_data[11:0];
          copy_o.zero_phase <= $signed(fill_data[27:16]);
        end
        4'd15: begin
          copy_o.coef_mu_trk   <= fill_data[4:0];
          copy_o.target_mu_trk <= fill_data[12:8];
          copy_o.mu_switch     <= fill_data[31:16];
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(burst_words_a, ZONE_WORDS >= 2)
  `URN_ASSERT(burst_last_word,
              burst_last_o == (burst_q && (burst_word_q == WORD_W'(ZONE_WORDS - 1))))
  `URN_ASSERT(burst_alone, burst_q |-> !apb_rd_i && !stage_we_i && !burst_start_i)
  `URN_ASSERT(stage_one_zone, stage_we_i && (stage_mask_q != '0) |-> stage_zone_i == stage_zone_q)
  `URN_ASSERT(valid_not_busy, copy_valid_q |-> !fill_busy_q)
  `URN_ASSERT(one_read, !(apb_pend_q && fill_pend_q))
  `URN_ASSERT(ready_holds_copy, zone_ready_o |=> $stable(copy_o))
  `URN_ASSERT(copy_flag_current, copy_valid_q |-> copy_committed_q == committed_q[tag_q])
  `URN_ASSERT_KNOWN(ready_known, zone_ready_o)
  `URN_ASSERT(grant_when_free, apb_rd_grant_o |-> !fill_rd && !burst_q)
  `URN_COVER(apb_waits_for_fill, apb_rd_i && fill_rd)

endmodule
