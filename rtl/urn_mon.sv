// =============================================================================
// urn_mon.sv
// Error power, signal power and SNR monitor
// =============================================================================

`include "urn_assert.svh"

module urn_mon
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_sector_cfg_t cfg_i,
  input  urn_err_beat_t   err_i,
  output urn_mon_result_t result_o,
  output logic            slip_o,

  // capture buffer
  input  urn_adc_beat_t   [NUM_READERS-1:0] adc_i,
  input  logic                              rd_gate_i,
  input  logic                              servo_gate_i,
  input  urn_deep_dec_t                     deep_i,
  input  urn_cap_ctl_t                      cap_ctl_i,
  output urn_cap_status_t                   cap_status_o,
  output logic            [      CAP_W-1:0] cap_rdata_o
);

  localparam int unsigned SqW = 2 * ERR_W - 1;  // err^2 fits 25 bits
  localparam int unsigned SumW = 40;
  localparam int unsigned WinW = 4;
  localparam int unsigned CountW = 16;
  localparam int unsigned PosW = 6;
  localparam int unsigned LogW = PosW + 8;
  localparam int unsigned MinWin = 3;
  localparam logic [11:0] DbScale = 12'd3083;  // 10 log10(2) in Q.10
  localparam int unsigned RankW = 4;
  localparam logic [15:0] CountOne = 16'd1;

  // slip check: blocks of 1,024 counted samples, limit M^2 x 128
  localparam int unsigned BlockW = 10;
  localparam int unsigned BlockSumW = 35;
  localparam int unsigned LimitW = 26;
  localparam int unsigned LimitShift = 7;
  localparam logic [BlockW:0] BlockLen = (BlockW + 1)'(1 << BlockW);

  // ===========================================================================
  // Input stage and window size
  // ===========================================================================

  logic         [LANES-1:0] take_q;
  err_sample_t  [LANES-1:0] err_q;
  comb_sample_t [LANES-1:0] sample_q;
  logic                     sos_q;
  logic         [ WinW-1:0] win_q;
  logic         [ WinW-1:0] win_new;
  tap_t                     main_tap_q;

  assign win_new = (cfg_i.glb.mon_window < WinW'(MinWin)) ? WinW'(MinWin) : cfg_i.glb.mon_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q     <= '0;
      err_q      <= '0;
      sample_q   <= '0;
      sos_q      <= 1'b0;
      win_q      <= WinW'(MinWin);
      main_tap_q <= '0;
    end else begin
      for (int unsigned k = 0; k < LANES; k++) begin
        take_q[k] <= (CNT_W'(k) < err_i.ctl.n) && !err_i.erase[k] && err_i.ctl.mark.in_sector;
      end
      err_q    <= err_i.err;
      sample_q <= err_i.sample;
      sos_q    <= err_i.ctl.mark.sos;
      if (err_i.ctl.mark.sos) begin
        win_q      <= win_new;
        main_tap_q <= cfg_i.zone.target[0];
      end
    end
  end

  // ===========================================================================
  // Window count and split of the beat
  // ===========================================================================

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_base;
  logic [CountW-1:0] count_room;
  logic [CountW-1:0] count_sum;
  logic [ RankW-1:0] rank       [LANES];
  logic [ RankW-1:0] taken;
  logic              window_end;

  logic [LANES-1:0] cur_q;
  logic [LANES-1:0] next_q;
  logic [  SqW-1:0] sq_err_q   [LANES];
  logic [  SqW-1:0] sq_sample_q[LANES];
  logic             end_q      [    4];
  logic             block_end_q[    4];
  logic             sos_pipe_q [    4];
  logic [ WinW-1:0] win_pipe_q [    4];

  // lanes taken below each lane, counted apart
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      rank[k] = RankW'(unsigned'($countones(take_q & ((LANES'(1'b1) << k) - LANES'(1'b1)))));
    end
    taken = RankW'(unsigned'($countones(take_q)));
  end

  assign count_base = sos_q ? '0 : count_q;
  assign count_room = (CountOne << win_q) - count_base;
  assign count_sum  = count_base + CountW'(taken);
  assign window_end = CountW'(taken) >= count_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      cur_q   <= '0;
      next_q  <= '0;
    end else begin
      count_q <= window_end ? count_sum - (CountOne << win_q) : count_sum;
      for (int unsigned k = 0; k < LANES; k++) begin
        cur_q[k]  <= take_q[k] && (CountW'(rank[k]) < count_room);
        next_q[k] <= take_q[k] && (CountW'(rank[k]) >= count_room);
      end
    end
  end

  // squares
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < LANES; k++) begin
      sq_err_q[k]    <= $unsigned(SqW'(err_q[k]) * SqW'(err_q[k]));
      sq_sample_q[k] <= $unsigned(SqW'(sample_q[k]) * SqW'(sample_q[k]));
    end
  end

  // ===========================================================================
  // Slip check: block count and split of the beat
  // ===========================================================================

  logic [BlockW-1:0] block_count_q;
  logic [BlockW-1:0] block_base;
  logic [  BlockW:0] block_room;
  logic [  BlockW:0] block_count_sum;
  logic              block_end;
  logic [ LANES-1:0] block_cur_q;
  logic [ LANES-1:0] block_next_q;

  assign block_base      = sos_q ? '0 : block_count_q;
  assign block_room      = BlockLen - (BlockW + 1)'(block_base);
  assign block_count_sum = (BlockW + 1)'(block_base) + (BlockW + 1)'(taken);
  assign block_end       = (BlockW + 1)'(taken) >= block_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_cur_q   <= '0;
      block_next_q  <= '0;
    end else begin
      block_count_q <= block_end ? BlockW'(block_count_sum - BlockLen) : BlockW'(block_count_sum);
      for (int unsigned k = 0; k < LANES; k++) begin
        block_cur_q[k]  <= take_q[k] && ((BlockW + 1)'(rank[k]) < block_room);
        block_next_q[k] <= take_q[k] && ((BlockW + 1)'(rank[k]) >= block_room);
      end
    end
  end

  // ===========================================================================
  // Adder trees for the two parts of the beat
  // ===========================================================================

  // Parts 0 and 2 close the current window, 1 and 3 open the next, and parts
  // 4 and 5 do the same for the slip check's block.
  localparam int unsigned Parts = 6;

  logic [  SqW:0] level1_q[Parts] [LANES/2];
  logic [SqW+1:0] level2_q[Parts] [LANES/4];
  logic [SqW+2:0] level3_q[Parts];

  function automatic logic [SqW:0] pick(input logic sel, input logic [SqW-1:0] value);
    return sel ? (SqW + 1)'(value) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < LANES / 2; i++) begin
      level1_q[0][i] <= pick(cur_q[2*i], sq_err_q[2*i]) + pick(cur_q[2*i+1], sq_err_q[2*i+1]);
      level1_q[1][i] <= pick(next_q[2*i], sq_err_q[2*i]) + pick(next_q[2*i+1], sq_err_q[2*i+1]);
      level1_q[2][i] <= pick(cur_q[2*i], sq_sample_q[2*i]) + pick(cur_q[2*i+1], sq_sample_q[2*i+1]);
      level1_q[3][i] <= pick(
        next_q[2*i], sq_sample_q[2*i]
      ) + pick(
        next_q[2*i+1], sq_sample_q[2*i+1]
      );
      level1_q[4][i] <= pick(
        block_cur_q[2*i], sq_err_q[2*i]
      ) + pick(
        block_cur_q[2*i+1], sq_err_q[2*i+1]
      );
      level1_q[5][i] <= pick(
        block_next_q[2*i], sq_err_q[2*i]
      ) + pick(
        block_next_q[2*i+1], sq_err_q[2*i+1]
      );
    end
    for (int unsigned s = 0; s < Parts; s++) begin
      for (int unsigned i = 0; i < LANES / 4; i++) begin
        level2_q[s][i] <= (SqW + 2)'(level1_q[s][2*i]) + (SqW + 2)'(level1_q[s][2*i+1]);
      end
      level3_q[s] <= (SqW + 3)'(level2_q[s][0]) + (SqW + 3)'(level2_q[s][1]);
    end
  end

  // window and block ends, start and size follow the tree
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q       <= '{default: '0};
      block_end_q <= '{default: '0};
      sos_pipe_q  <= '{default: '0};
      win_pipe_q  <= '{default: WinW'(MinWin)};
    end else begin
      end_q[0]       <= window_end;
      block_end_q[0] <= block_end;
      sos_pipe_q[0]  <= sos_q;
      win_pipe_q[0]  <= win_q;
      for (int unsigned i = 1; i < 4; i++) begin
        end_q[i]       <= end_q[i-1];
        block_end_q[i] <= block_end_q[i-1];
        sos_pipe_q[i]  <= sos_pipe_q[i-1];
        win_pipe_q[i]  <= win_pipe_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Window sums
  // ===========================================================================

  logic [SumW-1:0] acc_err_q;
  logic [SumW-1:0] acc_sample_q;
  logic [SumW-1:0] total_err;
  logic [SumW-1:0] total_sample;
  logic [SumW-1:0] sum_err_q;
  logic [SumW-1:0] sum_sample_q;
  logic            sum_valid_q;
  logic [WinW-1:0] sum_win_q;

  assign total_err    = (sos_pipe_q[3] ? '0 : acc_err_q) + SumW'(level3_q[0]);
  assign total_sample = (sos_pipe_q[3] ? '0 : acc_sample_q) + SumW'(level3_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_err_q    <= '0;
      acc_sample_q <= '0;
      sum_err_q    <= '0;
      sum_sample_q <= '0;
      sum_valid_q  <= 1'b0;
      sum_win_q    <= WinW'(MinWin);
    end else begin
      sum_valid_q <= end_q[3];
      if (end_q[3]) begin
        acc_err_q    <= SumW'(level3_q[1]);
        acc_sample_q <= SumW'(level3_q[3]);
        sum_err_q    <= total_err;
        sum_sample_q <= total_sample;
        sum_win_q    <= win_pipe_q[3];
      end else begin
        acc_err_q    <= total_err;
        acc_sample_q <= total_sample;
      end
    end
  end

  // ===========================================================================
  // Means and log2 of the sums
  // ===========================================================================

  function automatic logic [PosW-1:0] lead_one(input logic [SumW-1:0] value);
    logic [PosW-1:0] pos;
    pos = '0;
    for (int unsigned b = 0; b < SumW; b++) begin
      if (value[b]) begin
        pos = PosW'(b);
      end
    end
    return pos;
  endfunction

  logic        [    31:0] mse_q         [3];
  logic        [    31:0] power_q       [3];
  logic        [SumW-1:0] norm_err_q;
  logic        [SumW-1:0] norm_sample_q;
  logic        [PosW-1:0] pos_err_q;
  logic        [PosW-1:0] pos_sample_q;
  logic                   zero_err_q    [3];
  logic                   log_valid_q   [3];
  logic        [LogW-1:0] log_err_q;
  logic        [LogW-1:0] log_sample_q;
  logic signed [  LogW:0] log_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mse_q         <= '{default: '0};
      power_q       <= '{default: '0};
      norm_err_q    <= '0;
      norm_sample_q <= '0;
      pos_err_q     <= '0;
      pos_sample_q  <= '0;
      zero_err_q    <= '{default: '0};
      log_valid_q   <= '{default: '0};
      log_err_q     <= '0;
      log_sample_q  <= '0;
      log_diff_q    <= '0;
    end else begin
      // leading ones and means
      log_valid_q[0] <= sum_valid_q;
      zero_err_q[0]  <= (sum_err_q == '0);
      mse_q[0]       <= 32'(sum_err_q >> sum_win_q);
      power_q[0]     <= 32'(sum_sample_q >> sum_win_q);
      pos_err_q      <= lead_one(sum_err_q);
      pos_sample_q   <= lead_one(sum_sample_q);
      norm_err_q     <= sum_err_q;
      norm_sample_q  <= sum_sample_q;

      // eight bits after the leading one
      log_valid_q[1] <= log_valid_q[0];
      zero_err_q[1] <= zero_err_q[0];
      mse_q[1] <= mse_q[0];
      power_q[1] <= power_q[0];
      log_err_q <= {pos_err_q, 8'((norm_err_q << (PosW'(SumW - 1) - pos_err_q)) >> (SumW - 9))};
      log_sample_q <= {
        pos_sample_q, 8'((norm_sample_q << (PosW'(SumW - 1) - pos_sample_q)) >> (SumW - 9))
      };

      // difference
      log_valid_q[2] <= log_valid_q[1];
      zero_err_q[2]  <= zero_err_q[1];
      mse_q[2]       <= mse_q[1];
      power_q[2]     <= power_q[1];
      log_diff_q     <= $signed({1'b0, log_sample_q}) - $signed({1'b0, log_err_q});
    end
  end

  // ===========================================================================
  // SNR in dB and results
  // ===========================================================================

  logic signed [LogW+13:0] db_product;

  assign db_product = log_diff_q * $signed({1'b0, DbScale});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_o <= '0;
    end else begin
      result_o.valid <= log_valid_q[2];
      if (log_valid_q[2]) begin
        result_o.mse    <= mse_q[2];
        result_o.power  <= power_q[2];
        result_o.snr_db <= zero_err_q[2] ? 16'sh7FFF : 16'(db_product >>> 10);
      end
    end
  end

  // ===========================================================================
  // Slip check: block sums
  // ===========================================================================

  logic [BlockSumW-1:0] block_acc_q;
  logic [BlockSumW-1:0] block_total;
  logic [BlockSumW-1:0] block_sum_q;
  logic                 block_done_q;
  logic                 check_sos_q;

  assign block_total = (sos_pipe_q[3] ? '0 : block_acc_q) + BlockSumW'(level3_q[4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_acc_q  <= '0;
      block_sum_q  <= '0;
      block_done_q <= 1'b0;
      check_sos_q  <= 1'b0;
    end else begin
      block_done_q <= block_end_q[3];
      check_sos_q  <= sos_pipe_q[3];
      if (block_end_q[3]) begin
        block_acc_q <= BlockSumW'(level3_q[5]);
        block_sum_q <= block_total;
      end else begin
        block_acc_q <= block_total;
      end
    end
  end

  // ===========================================================================
  // Slip check: limit and event
  // ===========================================================================

  logic signed [2*TAP_W-1:0] main_square;
  logic        [ LimitW-1:0] limit_q;
  logic                      block_over;
  logic                      first_done_q;
  logic                      last_over_q;
  logic                      raised_q;
  logic                      raise_q;
  logic        [        1:0] slip_pipe_q;

  assign main_square = main_tap_q * main_tap_q;
  assign block_over  = block_sum_q > BlockSumW'(limit_q);

  // Block 0 holds the acquisition transient, so it only arms the check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q      <= '0;
      first_done_q <= 1'b0;
      last_over_q  <= 1'b0;
      raised_q     <= 1'b0;
      raise_q      <= 1'b0;
      slip_pipe_q  <= '0;
      slip_o       <= 1'b0;
    end else begin
      raise_q <= 1'b0;
      if (check_sos_q) begin
        limit_q      <= LimitW'($unsigned(main_square)) << LimitShift;
        first_done_q <= 1'b0;
        last_over_q  <= 1'b0;
        raised_q     <= 1'b0;
      end else if (block_done_q) begin
        raise_q      <= last_over_q && block_over && !raised_q;
        raised_q     <= raised_q || (last_over_q && block_over);
        last_over_q  <= first_done_q && block_over;
        first_done_q <= 1'b1;
      end
      slip_pipe_q <= {slip_pipe_q[0], raise_q};
      slip_o      <= slip_pipe_q[1];
    end
  end

  // ===========================================================================
  // Capture buffer
  // ===========================================================================

  urn_mon_cap #(
    .NUM_READERS(NUM_READERS)
  ) u_cap (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .adc_i       (adc_i),
    .rd_gate_i   (rd_gate_i),
    .servo_gate_i(servo_gate_i),
    .err_i       (err_i),
    .deep_i      (deep_i),
    .ctl_i       (cap_ctl_i),
    .status_o    (cap_status_o),
    .rdata_o     (cap_rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(count_in_window, !sos_q |-> count_q < (CountOne << win_q))
  `URN_ASSERT(split_disjoint, (cur_q & next_q) == '0)
  `URN_ASSERT(next_only_at_end, (next_q != '0) |-> end_q[0])
  `URN_ASSERT(window_min, win_q >= WinW'(MinWin))
  `URN_ASSERT_KNOWN(valid_known, result_o.valid)
  `URN_ASSERT(block_split_disjoint, (block_cur_q & block_next_q) == '0)
  `URN_ASSERT(block_next_only_at_end, (block_next_q != '0) |-> block_end_q[0])
  `URN_ASSERT(block_end_not_at_sos, !(block_done_q && check_sos_q))
  `URN_ASSERT_KNOWN(slip_known, slip_o)

  // unused configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.zone, cfg_i.zone_idx, cfg_i.load_preset, cfg_i.glb.enable,
                        cfg_i.glb.preamble_len, cfg_i.glb.sync_pattern, cfg_i.glb.sync_len,
                        cfg_i.glb.sync_tol, cfg_i.glb.sync_window, cfg_i.glb.data_len,
                        cfg_i.glb.freeze, err_i.ctl.mark.eos,
                        err_i.ctl.mark.eos_servo, err_i.ctl.mark.servo};

endmodule
