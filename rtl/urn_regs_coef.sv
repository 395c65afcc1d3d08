// =============================================================================
// urn_regs_coef.sv
// Preset bank, coefficient snapshot and their readback
// =============================================================================

`include "urn_assert.svh"

module urn_regs_coef
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  wr_i,
  input  logic  [            6:0]               wr_word_i,
  input  logic  [           31:0]               wr_data_i,
  input  logic                                  commit_i,
  input  logic                                  snap_i,
  input  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_i,
  input  tap_t  [TARGET_TAPS-1:0]               target_i,
  input  logic                                  sos_i,
  input  logic  [   PRESET_W-1:0]               preset_sel_i,
  input  logic                                  rd_preset_i,
  input  logic                                  rd_snap_i,
  input  logic                                  rd_target_i,
  input  logic  [            6:0]               rd_word_i,
  output logic  [           31:0]               rd_data_o,
  output coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef_o
);

  localparam int unsigned PairW = $clog2(FIR_TAPS / 2);
  localparam int unsigned ReaderW = 2;
  localparam int unsigned RdrW = $clog2(NUM_READERS);

  // ===========================================================================
  // Preset bank, shadow then committed
  // ===========================================================================

  coef_t                                 preset_shadow_q [PRESETS][NUM_READERS][FIR_TAPS];
  coef_t                                 preset_q        [PRESETS][NUM_READERS][FIR_TAPS];
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] active_preset_q;

  logic  [      1:0] preset_set;
  logic  [ RdrW-1:0] preset_reader;
  logic  [PairW-1:0] preset_pair;
  logic              preset_we;
  coef_t             preset_even;
  coef_t             preset_odd;

  assign preset_even   = coef_t'(wr_data_i[11:0]);
  assign preset_odd    = coef_t'(wr_data_i[27:16]);
  assign preset_set    = wr_word_i[6:5];
  assign preset_reader = wr_word_i[RdrW+2:3];
  assign preset_pair   = wr_word_i[PairW-1:0];
  assign preset_we     = wr_i && (32'(wr_word_i[4:3]) < NUM_READERS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_shadow_q <= '{default: '0};
      preset_q        <= '{default: '0};
    end else begin
      if (preset_we) begin
        preset_shadow_q[preset_set][preset_reader][{preset_pair, 1'b0}] <= preset_even;
        preset_shadow_q[preset_set][preset_reader][{preset_pair, 1'b1}] <= preset_odd;
      end
      if (commit_i) begin
        preset_q <= preset_shadow_q;
      end
    end
  end

  // presets of the zone copy, taken with the sector start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_preset_q <= '0;
    end else if (sos_i) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          active_preset_q[r][t] <= preset_q[preset_sel_i][r][t];
        end
      end
    end
  end

  assign preset_coef_o = active_preset_q;

  // ===========================================================================
  // Coefficient snapshot
  // ===========================================================================

  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] snap_coef_q;
  tap_t  [TARGET_TAPS-1:0]               snap_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_coef_q   <= '0;
      snap_target_q <= '0;
    end else if (snap_i) begin
      snap_coef_q   <= coef_i;
      snap_target_q <= target_i;
    end
  end

  // ===========================================================================
  // Readback
  // ===========================================================================

  // preset and snapshot words hold an even tap in the low half
  function automatic logic [31:0] coef_pair(input coef_t even, input coef_t odd);
    return {4'd0, odd, 4'd0, even};
  endfunction

  logic [31:0] read_data;

  always_comb begin
    logic [ReaderW-1:0] reader;
    logic [  PairW-1:0] pair;
    logic [        1:0] set;

    reader    = rd_word_i[4:3];
    pair      = rd_word_i[PairW-1:0];
    set       = rd_word_i[6:5];
    read_data = '0;

    if (rd_preset_i) begin
      if (32'(reader) < NUM_READERS) begin
        read_data = coef_pair(
          preset_shadow_q[set][reader[RdrW-1:0]][{
            pair, 1'b0
          }],
          preset_shadow_q[set][reader[RdrW-1:0]][{
            pair, 1'b1
          }]
        );
      end
    end else if (rd_snap_i) begin
      if (32'(reader) < NUM_READERS) begin
        read_data = coef_pair(snap_coef_q[reader[RdrW-1:0]][{pair, 1'b0}],
                              snap_coef_q[reader[RdrW-1:0]][{pair, 1'b1}]);
      end
    end else if (rd_target_i) begin
      case (rd_word_i[1:0])
        2'd0:    read_data = {6'd0, snap_target_q[1], 6'd0, snap_target_q[0]};
        2'd1:    read_data = {6'd0, snap_target_q[3], 6'd0, snap_target_q[2]};
        default: read_data = {22'd0, snap_target_q[4]};
      endcase
    end
  end

  assign rd_data_o = read_data;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{wr_data_i[31:28], wr_data_i[15:12]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(one_read_range, $onehot0({rd_preset_i, rd_snap_i, rd_target_i}))
  `URN_ASSERT(target_word_in_range, rd_target_i |-> rd_word_i[1:0] != 2'd3)

endmodule
