// =============================================================================
// urn_comb.sv
// FIR branch per reader and branch sum
// =============================================================================

`include "urn_assert.svh"

module urn_comb
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  // only the tap counts of the configuration are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                                 cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  urn_baud_ctl_t                                   ctl_i,
  input  interp_sample_t  [NUM_READERS-1:0][   LANES-1:0] sample_i,
  input  logic            [NUM_READERS-1:0]               erase_i,
  input  logic            [NUM_READERS-1:0]               mask_i,
  input  coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] coef_i,
  output urn_comb_beat_t                                  comb_o,
  output logic            [      LANES-1:0]               empty_o,
  output logic                                            sat_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned HIST_LEN = FIR_TAPS - 1;
  localparam int unsigned SEQ_LEN = HIST_LEN + LANES;
  localparam int unsigned COEF_FRAC_W = 9;
  localparam int unsigned DIGITS = INTERP_W / 2;
  localparam int unsigned ROW_W = COEF_W + 1;
  localparam int unsigned PROD_W = COEF_W + INTERP_W;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned TOTAL_W = SUM_W + 5;
  localparam int unsigned COUNT_W = $clog2(NUM_READERS + 1);

  typedef logic [PROD_W-1:0] part_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic [FIR_TAPS-1:0] tap_mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  // a value held as the sum of two words, modulo 2^TOTAL_W
  typedef struct packed {
    total_t sum;
    total_t carry;
  } redundant_t;

  // radix-4 Booth digit of a sample: magnitude one or two, and a sign that is
  // never set on a zero digit
  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } booth_t;

  typedef booth_t [DIGITS-1:0] digits_t;

  // Stage 3 forms twice the scaled sum, so that every case drops the same
  // ten bits. A contributing reader enters as 2 S_r (unscaled), 4 S_r (one
  // of two), 2 S_r + 4 S_r (one of three) or S_r + 2 S_r (two of three).
  typedef struct packed {
    logic [NUM_READERS-1:0] first_x1;
    logic [NUM_READERS-1:0] first_x2;
    logic [NUM_READERS-1:0] second_x2;
    logic [NUM_READERS-1:0] second_x4;
  } weight_t;

  // a product held as two words whose sum is the product plus ProdBias
  typedef struct packed {
    part_t sum;
    part_t carry;
  } product_t;

  // Each row of a product is biased by half its range, so that every word is
  // positive and the two words add to the product plus this sum of the biases.
  localparam int unsigned ProdBias = (1 << (ROW_W - 1)) * (((1 << (2 * DIGITS)) - 1) / 3);
  localparam total_t TreeBias = total_t'(FIR_TAPS * ProdBias);

  localparam total_t CombMax = total_t'((1 << (COMB_W - 1)) - 1);
  localparam total_t CombMin = total_t'(-(1 << (COMB_W - 1)));
  localparam total_t RoundBit = total_t'(1 << (COEF_FRAC_W - 1));

  // stage-3 operands: two scaled pairs of every reader and the rounding bit
  localparam int unsigned OPERANDS = 4 * NUM_READERS + 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // value, twice the value or zero, as an AND-OR of two selects
  function automatic total_t pick(input total_t value, input logic once, input logic twice);
    pick = (once ? value : total_t'(0)) | (twice ? value <<< 1 : total_t'(0));
  endfunction

  function automatic comb_sample_t round_sat(input total_t value);
    if (value > CombMax) begin
      round_sat = comb_sample_t'(CombMax);
    end else if (value < CombMin) begin
      round_sat = comb_sample_t'(CombMin);
    end else begin
      round_sat = comb_sample_t'(value);
    end
  endfunction

  function automatic redundant_t add3(input total_t a, input total_t b, input total_t c);
    add3.sum   = a ^ b ^ c;
    add3.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
  endfunction

  function automatic redundant_t add4(input redundant_t x, input redundant_t y);
    redundant_t partial;
    partial = add3(x.sum, x.carry, y.sum);
    add4    = add3(partial.sum, partial.carry, y.carry);
  endfunction

  function automatic digits_t booth(input interp_sample_t value);
    logic [INTERP_W:0] bits;
    bits = {value, 1'b0};
    for (int unsigned i = 0; i < DIGITS; i++) begin
      booth[i].one = bits[2*i+1] ^ bits[2*i];
      booth[i].two = (bits[2*i+2] & ~bits[2*i+1] & ~bits[2*i])
                   | (~bits[2*i+2] & bits[2*i+1] & bits[2*i]);
      booth[i].neg = bits[2*i+2] & ~(bits[2*i+1] & bits[2*i]);
    end
  endfunction

  // Rows of coef times the digits, each row with its sign bit inverted, which
  // adds half its range, and the +1 of every negative row in a word of its
  // own. The six words are reduced by 3:2 compressors to two.
  function automatic product_t product(input coef_t coef, input digits_t digit);
    part_t [ DIGITS:0] word;
    logic  [ROW_W-1:0] multiple;
    logic  [ROW_W-1:0] row;
    part_t             low;
    part_t             high;

    word[DIGITS] = '0;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      multiple = '0;
      if (digit[i].one) begin
        multiple = $unsigned(ROW_W'(coef));
      end else if (digit[i].two) begin
        multiple = $unsigned(ROW_W'(coef)) << 1;
      end
      row               = digit[i].neg ? ~multiple : multiple;
      row[ROW_W-1]      = ~row[ROW_W-1];
      word[i]           = part_t'(row) << (2 * i);
      word[DIGITS][2*i] = digit[i].neg;
    end

    // 6 to 4 to 3 to 2 words
    low     = word[0] ^ word[1] ^ word[2];
    high    = ((word[0] & word[1]) | (word[0] & word[2]) | (word[1] & word[2])) << 1;
    word[0] = low;
    word[1] = high;
    low     = word[3] ^ word[4] ^ word[5];
    high    = ((word[3] & word[4]) | (word[3] & word[5]) | (word[4] & word[5])) << 1;
    word[2] = low;
    word[3] = high;
    low     = word[0] ^ word[1] ^ word[2];
    high    = ((word[0] & word[1]) | (word[0] & word[2]) | (word[1] & word[2])) << 1;
    word[0] = low;
    word[1] = high;
    low     = word[0] ^ word[1] ^ word[3];
    high    = ((word[0] & word[1]) | (word[0] & word[3]) | (word[1] & word[3])) << 1;

    product.sum   = low;
    product.carry = high;
  endfunction

  function automatic logic saturates(input total_t value);
    saturates = (value > CombMax) || (value < CombMin);
  endfunction

  // taps t up to the last tap of a contiguous window, which is how far back
  // the branch reaches
  function automatic tap_mask_t tap_reach(input tap_mask_t window);
    logic later;
    later = 1'b0;
    for (int i = FIR_TAPS - 1; i >= 0; i--) begin
      later        = later | window[i];
      tap_reach[i] = later;
    end
  endfunction

  // ===========================================================================
  // Sector window
  // ===========================================================================

  tap_mask_t [NUM_READERS-1:0] tap_en_q;
  tap_mask_t [NUM_READERS-1:0] tap_en;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      tap_en[r] = ctl_i.mark.sos ? fir_window(cfg_i.zone.fir_taps[r]) : tap_en_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_en_q <= '0;
    end else if (ctl_i.mark.sos) begin
      tap_en_q <= tap_en;
    end
  end

  // ===========================================================================
  // History and sample sequence
  // ===========================================================================

  // seq[0] is the oldest history sample, seq[HIST_LEN + k] is lane k, and
  // every sample has its erasure flag beside it in seq_erase
  interp_sample_t [NUM_READERS-1:0][HIST_LEN-1:0] hist_q;
  interp_sample_t [NUM_READERS-1:0][HIST_LEN-1:0] hist_d;
  interp_sample_t [NUM_READERS-1:0][ SEQ_LEN-1:0] seq;
  logic           [NUM_READERS-1:0][HIST_LEN-1:0] hist_erase_q;
  logic           [NUM_READERS-1:0][HIST_LEN-1:0] hist_erase_d;
  logic           [NUM_READERS-1:0][ SEQ_LEN-1:0] seq_erase;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned i = 0; i < HIST_LEN; i++) begin
        seq[r][i]       = hist_q[r][HIST_LEN-1-i];
        seq_erase[r][i] = hist_erase_q[r][HIST_LEN-1-i];
      end
      for (int unsigned k = 0; k < LANES; k++) begin
        seq[r][HIST_LEN+k]       = sample_i[r][k];
        seq_erase[r][HIST_LEN+k] = erase_i[r];
      end
    end
  end

  // newest history entry is the last valid lane, and a sector starts empty
  // and not erased
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned i = 0; i < HIST_LEN; i++) begin
        hist_d[r][i]       = '0;
        hist_erase_d[r][i] = 1'b0;
        for (int unsigned n = 0; n <= LANES; n++) begin
          if ((ctl_i.n == cnt_t'(n)) && !(ctl_i.mark.sos && (HIST_LEN - 1 + n - i < HIST_LEN))) begin
            hist_d[r][i]       = seq[r][HIST_LEN-1+n-i];
            hist_erase_d[r][i] = seq_erase[r][HIST_LEN-1+n-i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q       <= '0;
      hist_erase_q <= '0;
    end else begin
      hist_q       <= hist_d;
      hist_erase_q <= hist_erase_d;
    end
  end

  // ===========================================================================
  // Stage 1: products in carry-save form
  // ===========================================================================

  // Each product is registered as two words from the Booth rows of its sample,
  // with no carry-propagate add, so that no stage holds a full multiplier.
  product_t      [NUM_READERS-1:0][      LANES-1:0][FIR_TAPS-1:0] prod_q;
  digits_t       [NUM_READERS-1:0][    SEQ_LEN-1:0]               seq_digits;
  tap_mask_t     [NUM_READERS-1:0][      LANES-1:0]               term_en_d;
  urn_baud_ctl_t                                                  ctl_s1_q;
  tap_mask_t     [NUM_READERS-1:0]                                reach;
  logic          [      LANES-1:0][NUM_READERS-1:0]               spoilt;
  logic          [      LANES-1:0][NUM_READERS-1:0]               contrib;
  count_t                                                         live_count;
  count_t        [      LANES-1:0]                                clean_count;
  weight_t       [      LANES-1:0]                                weight_d;
  weight_t       [      LANES-1:0]                                weight_s1_q;
  logic          [      LANES-1:0]                                erase_d;
  logic          [      LANES-1:0]                                erase_s1_q;

  // tap window and empty history of a first beat
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          term_en_d[r][k][t] = tap_en[r][t] && !(ctl_i.mark.sos && (t > k));
        end
      end
      for (int unsigned i = 0; i < SEQ_LEN; i++) begin
        seq_digits[r][i] = booth(seq[r][i]);
      end
    end
  end

  // Products are data only and need no reset. A product outside the window is
  // set to the bias alone at its register, behind the rows, so that the sos
  // decode stays off the product path and the adder tree gets no enable
  // fan-out.
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          if (term_en_d[r][k][t]) begin
            prod_q[r][k][t] <= product(coef_i[r][t], seq_digits[r][HIST_LEN+k-t]);
          end else begin
            prod_q[r][k][t] <= '{part_t'(ProdBias), part_t'(0)};
          end
        end
      end
    end
  end

  // Lane k of a branch is spoilt when any sample its taps reach, x[k - L] to
  // x[k] with L the last tap of the window, is erased. The lanes of the beat
  // carry erase_i, and the history of a first beat is not erased. The window
  // is the registered one, because the history of a first beat is not used.
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      reach[r] = tap_reach(tap_en_q[r]);
      for (int unsigned k = 0; k < LANES; k++) begin
        spoilt[k][r] = erase_i[r];
        for (int unsigned t = k + 1; t < FIR_TAPS; t++) begin
          spoilt[k][r] = spoilt[k][r]
                       | (reach[r][t] && !ctl_i.mark.sos && seq_erase[r][HIST_LEN+k-t]);
        end
      end
    end
  end

  // scale of the contributing branches, lane by lane
  always_comb begin
    live_count = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      live_count = live_count + count_t'(mask_i[r]);
    end

    for (int unsigned k = 0; k < LANES; k++) begin
      contrib[k]     = mask_i & ~spoilt[k];
      erase_d[k]     = |(mask_i & spoilt[k]);
      clean_count[k] = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        clean_count[k] = clean_count[k] + count_t'(contrib[k][r]);
      end

      weight_d[k] = '{first_x1: '0, first_x2: contrib[k], second_x2: '0, second_x4: '0};
      if ((clean_count[k] == count_t'(1)) && (live_count > count_t'(1))) begin
        weight_d[k].first_x2  = (live_count == count_t'(3)) ? contrib[k] : '0;
        weight_d[k].second_x4 = contrib[k];
      end else if ((clean_count[k] == count_t'(2)) && (live_count == count_t'(3))) begin
        weight_d[k].first_x1  = contrib[k];
        weight_d[k].first_x2  = '0;
        weight_d[k].second_x2 = contrib[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s1_q    <= '0;
      weight_s1_q <= '0;
      erase_s1_q  <= '0;
    end else begin
      ctl_s1_q    <= ctl_i;
      weight_s1_q <= weight_d;
      erase_s1_q  <= erase_d;
    end
  end

  // ===========================================================================
  // Stage 2: carry-save tree per branch and lane
  // ===========================================================================

  localparam int unsigned TREE_LEVELS = $clog2(FIR_TAPS);

  redundant_t    [NUM_READERS-1:0][   LANES-1:0] sum_d;
  redundant_t    [NUM_READERS-1:0][   LANES-1:0] sum_q;
  redundant_t    [  TREE_LEVELS:0][FIR_TAPS-1:0] node;
  urn_baud_ctl_t                                 ctl_s2_q;
  weight_t       [      LANES-1:0]               weight_s2_q;
  logic          [      LANES-1:0]               erase_s2_q;

  // The two words of a product start as one redundant pair, and pairs are
  // merged by 4:2 compressors. The biases of the 16 products leave with one
  // more 3:2 level. The stage ends without a carry-propagate add, which the
  // next stage does once for the sum.
  always_comb begin
    node = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          node[0][t].sum   = total_t'(prod_q[r][k][t].sum);
          node[0][t].carry = total_t'(prod_q[r][k][t].carry);
        end
        for (int unsigned level = 1; level <= TREE_LEVELS; level++) begin
          for (int unsigned i = 0; i < (FIR_TAPS >> level); i++) begin
            node[level][i] = add4(node[level-1][2*i], node[level-1][2*i+1]);
          end
        end
        sum_d[r][k] = add3(node[TREE_LEVELS][0].sum, node[TREE_LEVELS][0].carry, -TreeBias);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s2_q    <= '0;
      weight_s2_q <= '0;
      erase_s2_q  <= '0;
    end else begin
      ctl_s2_q    <= ctl_s1_q;
      weight_s2_q <= weight_s1_q;
      erase_s2_q  <= erase_s1_q;
    end
  end

  // ===========================================================================
  // Stage 3: combined sum
  // ===========================================================================

  typedef logic [TOTAL_W-1:0] word_t;

  word_t          [LANES-1:0][OPERANDS-1:0] operand;
  word_t          [LANES-1:0][         1:0] operand_pair;
  total_t         [LANES-1:0]               total;
  total_t         [LANES-1:0]               rounded;
  logic           [LANES-1:0]               lane_valid;
  urn_comb_beat_t                           comb_d;
  logic           [LANES-1:0]               empty_d;
  logic                                     sat_d;

  // The scale enters the carry-save sum as operand selects, and the shared
  // compressor tree reduces the words, so the stage keeps a single
  // carry-propagate add and a fixed shift.
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        operand[k][4*r] =
          pick(sum_q[r][k].sum, weight_s2_q[k].first_x1[r], weight_s2_q[k].first_x2[r]);
        operand[k][4*r+1] =
          pick(sum_q[r][k].carry, weight_s2_q[k].first_x1[r], weight_s2_q[k].first_x2[r]);
        operand[k][4*r+2] =
          pick(sum_q[r][k].sum <<< 1, weight_s2_q[k].second_x2[r], weight_s2_q[k].second_x4[r]);
        operand[k][4*r+3] =
          pick(sum_q[r][k].carry <<< 1, weight_s2_q[k].second_x2[r], weight_s2_q[k].second_x4[r]);
      end
      operand[k][OPERANDS-1] = RoundBit <<< 1;
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane_tree
    urn_csa_tree #(
      .WIDTH(TOTAL_W),
      .WORDS(OPERANDS),
      .KEEP (2)
    ) u_tree (
      .words_i(operand[k]),
      .words_o(operand_pair[k])
    );
  end

  always_comb begin
    comb_d     = '0;
    empty_d    = '0;
    sat_d      = 1'b0;
    comb_d.ctl = ctl_s2_q;
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_valid[k] = cnt_t'(k) < ctl_s2_q.n;
      total[k]      = total_t'(operand_pair[k][0] + operand_pair[k][1]);
      rounded[k]    = total[k] >>> (COEF_FRAC_W + 1);
      if (lane_valid[k]) begin
        comb_d.sample[k] = round_sat(rounded[k]);
        comb_d.erase[k]  = erase_s2_q[k];
        empty_d[k]       = erase_s2_q[k] && (weight_s2_q[k] == '0);
        sat_d            = sat_d | saturates(rounded[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_o  <= '0;
      empty_o <= '0;
      sat_o   <= 1'b0;
    end else begin
      comb_o  <= comb_d;
      empty_o <= empty_d;
      sat_o   <= sat_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic idle_lanes_clear(input urn_comb_beat_t beat,
                                            input logic [LANES-1:0] empty);
    idle_lanes_clear = 1'b1;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (cnt_t'(k) >= beat.ctl.n) begin
        if ((beat.sample[k] != comb_sample_t'(0)) || beat.erase[k] || empty[k]) begin
          idle_lanes_clear = 1'b0;
        end
      end
    end
  endfunction

  // lanes whose branches are scaled up, which only an erased lane may be
  function automatic logic [LANES-1:0] scaled_lanes(input weight_t [LANES-1:0] weight);
    for (int unsigned k = 0; k < LANES; k++) begin
      scaled_lanes[k] = (weight[k].first_x1 | weight[k].second_x2 | weight[k].second_x4) != '0;
    end
  endfunction

  `URN_ASSERT(n_in_range_a, ctl_i.n <= cnt_t'(LANES))
  `URN_ASSERT_KNOWN(ctl_known_a, comb_o.ctl)
  `URN_ASSERT_IMPLY(ctl_latency_a, $past(rst_ni, 1) && $past(rst_ni, 2) && $past(rst_ni, 3),
                    comb_o.ctl == $past(ctl_i, LAT_COMB))
  `URN_ASSERT(idle_lanes_zero_a, idle_lanes_clear(comb_o, empty_o))
  `URN_ASSERT(empty_is_erased_a, (empty_o & ~comb_o.erase) == '0)
  `URN_ASSERT_IMPLY(sat_needs_lane_a, sat_o, comb_o.ctl.n != cnt_t'(0))
  `URN_STATIC_ASSERT(latency_matches_a, LAT_COMB == 3)
  `URN_STATIC_ASSERT(readers_scaled_a, NUM_READERS <= 3)
  `URN_ASSERT(scale_needs_erase_a, (scaled_lanes(weight_s2_q) & ~erase_s2_q) == '0)

endmodule
