// =============================================================================
// urn_comb.sv
// FIR branch per reader and branch sum
// =============================================================================

`include "urn_assert.svh"

module urn_comb
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned NUM_READERS = 3,
  localparam int unsigned SUBSETS     = 1 << NUM_READERS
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
  input  share_scale_t    [    SUBSETS-1:0]               scale_i,
  input  logic            [NUM_READERS-1:0]               scale_mask_i,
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
  localparam int unsigned TREE_W = SUM_W + 5;
  localparam int unsigned TOTAL_W = SUM_W + 2 + SHARE_SCALE_W + 1;
  localparam int unsigned COUNT_W = $clog2(NUM_READERS + 1);
  localparam int unsigned SCALE_DIGITS = SHARE_SCALE_W / 2 + 1;
  localparam int unsigned ROUND_SHIFT = COEF_FRAC_W + SHARE_SCALE_FRAC;

  typedef logic [PROD_W-1:0] part_t;
  typedef logic [TREE_W-1:0] tree_word_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic [FIR_TAPS-1:0] tap_mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  // a value held as the sum of two words, modulo 2^TREE_W or 2^TOTAL_W
  typedef struct packed {
    tree_word_t sum;
    tree_word_t carry;
  } tree_pair_t;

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
  typedef booth_t [SCALE_DIGITS-1:0] scale_digits_t;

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
  localparam total_t RoundBit = total_t'(1 << (ROUND_SHIFT - 1));

  localparam share_scale_t ScaleOne = share_scale_t'(1 << SHARE_SCALE_FRAC);
  localparam share_scale_t ScaleTwo = share_scale_t'(2 << SHARE_SCALE_FRAC);
  localparam share_scale_t ScaleThree = share_scale_t'(3 << SHARE_SCALE_FRAC);
  localparam share_scale_t ScaleHalves = share_scale_t'(3 << (SHARE_SCALE_FRAC - 1));

  // stage-3 operands: C times each scale digit as two words, and one word
  // with the rounding bit and the negation ones
  localparam int unsigned OPERANDS = 2 * SCALE_DIGITS + 1;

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

  function automatic tree_pair_t tree_add3(input tree_word_t a, input tree_word_t b,
                                           input tree_word_t c);
    tree_add3.sum   = a ^ b ^ c;
    tree_add3.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic tree_pair_t add4(input tree_pair_t x, input tree_pair_t y);
    tree_pair_t partial;
    partial = tree_add3(x.sum, x.carry, y.sum);
    add4    = tree_add3(partial.sum, partial.carry, y.carry);
  endfunction

  function automatic count_t ones(input logic [NUM_READERS-1:0] set);
    ones = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      ones = ones + count_t'(set[r]);
    end
  endfunction

  // N / K, the scale while the shares of the live set are unknown
  function automatic share_scale_t even_scale(input count_t live, input count_t clean);
    even_scale = ScaleOne;
    if ((clean == count_t'(1)) && (live == count_t'(2))) begin
      even_scale = ScaleTwo;
    end else if ((clean == count_t'(1)) && (live == count_t'(3))) begin
      even_scale = ScaleThree;
    end else if ((clean == count_t'(2)) && (live == count_t'(3))) begin
      even_scale = ScaleHalves;
    end
  endfunction

  function automatic scale_digits_t scale_booth(input share_scale_t value);
    logic [2*SCALE_DIGITS:0] bits;
    bits = {(2 * SCALE_DIGITS)'(value), 1'b0};
    for (int unsigned i = 0; i < SCALE_DIGITS; i++) begin
      scale_booth[i].one = bits[2*i+1] ^ bits[2*i];
      scale_booth[i].two = (bits[2*i+2] & ~bits[2*i+1] & ~bits[2*i])
                         | (~bits[2*i+2] & bits[2*i+1] & bits[2*i]);
      scale_booth[i].neg = bits[2*i+2] & ~(bits[2*i+1] & bits[2*i]);
    end
  endfunction

  // One Booth row of C, complemented for a negative digit. The ones that
  // complete the negation are added in the constant word.
  function automatic total_t scale_row(input total_t value, input booth_t digit);
    total_t multiple;
    multiple  = pick(value, digit.one, digit.two);
    scale_row = digit.neg ? ~multiple : multiple;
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
  logic          [      LANES-1:0][NUM_READERS-1:0]               contrib_s1_q;
  logic          [      LANES-1:0]                                erase_d;
  logic          [      LANES-1:0]                                erase_s1_q;
  logic          [NUM_READERS-1:0]                                live_s1_q;
  share_scale_t  [    SUBSETS-1:0]                                table_s1_q;
  logic                                                           shares_s1_q;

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

  // contributing branches, lane by lane
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      contrib[k] = mask_i & ~spoilt[k];
      erase_d[k] = |(mask_i & spoilt[k]);
    end
  end

  // The scale table is taken with the beat, so that a table published while
  // the beat is in stage 1 does not reach it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s1_q     <= '0;
      contrib_s1_q <= '0;
      erase_s1_q   <= '0;
      live_s1_q    <= '0;
      table_s1_q   <= '0;
      shares_s1_q  <= 1'b0;
    end else begin
      ctl_s1_q     <= ctl_i;
      contrib_s1_q <= contrib;
      erase_s1_q   <= erase_d;
      live_s1_q    <= mask_i;
      table_s1_q   <= scale_i;
      shares_s1_q  <= (scale_mask_i == mask_i);
    end
  end

  // ===========================================================================
  // Stage 2: carry-save tree per branch and lane
  // ===========================================================================

  localparam int unsigned TREE_LEVELS = $clog2(FIR_TAPS);

  typedef logic [TOTAL_W-1:0] word_t;

  redundant_t    [NUM_READERS-1:0][        LANES-1:0] branch_sum;
  tree_pair_t    [  TREE_LEVELS:0][     FIR_TAPS-1:0] node;
  word_t         [      LANES-1:0][2*NUM_READERS-1:0] branch_word;
  word_t         [      LANES-1:0][              1:0] sum_d;
  word_t         [      LANES-1:0][              1:0] sum_q;
  share_scale_t  [      LANES-1:0]                    lane_scale;
  scale_digits_t [      LANES-1:0]                    digits_s2_q;
  urn_baud_ctl_t                                      ctl_s2_q;
  logic          [      LANES-1:0]                    erase_s2_q;
  logic          [      LANES-1:0]                    empty_s2_q;

  // The two words of a product start as one redundant pair, and pairs are
  // merged by 4:2 compressors. Every word of the tree is a positive value
  // below the sum of the products and their biases, so no carry leaves the
  // tree and the pair widens to the scaled range without a sign fix. The
  // biases of the 16 products leave with one 3:2 level at that width.
  always_comb begin
    node = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          node[0][t].sum   = tree_word_t'(prod_q[r][k][t].sum);
          node[0][t].carry = tree_word_t'(prod_q[r][k][t].carry);
        end
        for (int unsigned level = 1; level <= TREE_LEVELS; level++) begin
          for (int unsigned i = 0; i < (FIR_TAPS >> level); i++) begin
            node[level][i] = add4(node[level-1][2*i], node[level-1][2*i+1]);
          end
        end
        branch_sum[r][k] =
          add3(total_t'(node[TREE_LEVELS][0].sum), total_t'(node[TREE_LEVELS][0].carry), -TreeBias);
      end
    end
  end

  // C as one pair per lane from the contributing branches
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        branch_word[k][2*r]   = contrib_s1_q[k][r] ? branch_sum[r][k].sum : '0;
        branch_word[k][2*r+1] = contrib_s1_q[k][r] ? branch_sum[r][k].carry : '0;
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_branch_tree
    urn_csa_tree #(
      .WIDTH(TOTAL_W),
      .WORDS(2 * NUM_READERS),
      .KEEP (2)
    ) u_tree (
      .words_i(branch_word[k]),
      .words_o(sum_d[k])
    );
  end

  // scale of each lane, from the shares when the table fits the live set
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_scale[k] = ScaleOne;
      if (erase_s1_q[k] && (contrib_s1_q[k] != '0)) begin
        lane_scale[k] = shares_s1_q ? table_s1_q[contrib_s1_q[k]] :
          even_scale(ones(live_s1_q), ones(contrib_s1_q[k]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s2_q    <= '0;
      digits_s2_q <= '0;
      erase_s2_q  <= '0;
      empty_s2_q  <= '0;
    end else begin
      ctl_s2_q <= ctl_s1_q;
      for (int unsigned k = 0; k < LANES; k++) begin
        digits_s2_q[k] <= scale_booth(lane_scale[k]);
        erase_s2_q[k]  <= erase_s1_q[k];
        empty_s2_q[k]  <= erase_s1_q[k] && (contrib_s1_q[k] == '0);
      end
    end
  end

  // ===========================================================================
  // Stage 3: combined sum
  // ===========================================================================

  word_t          [LANES-1:0][OPERANDS-1:0] operand;
  word_t          [LANES-1:0][         1:0] operand_pair;
  total_t         [LANES-1:0]               total;
  total_t         [LANES-1:0]               rounded;
  logic           [LANES-1:0]               lane_valid;
  urn_comb_beat_t                           comb_d;
  logic           [LANES-1:0]               empty_d;
  logic                                     sat_d;

  // The scale enters as Booth rows of C, and one compressor tree reduces
  // them, so the stage keeps a single carry-propagate add and a fixed shift.
  // A negated row needs 4^d for each of its two words, which is bit 2d + 1
  // of the constant word.
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      operand[k][OPERANDS-1] = RoundBit;
      for (int unsigned d = 0; d < SCALE_DIGITS; d++) begin
        operand[k][2*d]               = scale_row(sum_q[k][0], digits_s2_q[k][d]) <<< (2 * d);
        operand[k][2*d+1]             = scale_row(sum_q[k][1], digits_s2_q[k][d]) <<< (2 * d);
        operand[k][OPERANDS-1][2*d+1] = digits_s2_q[k][d].neg;
      end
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
      rounded[k]    = total[k] >>> ROUND_SHIFT;
      if (lane_valid[k]) begin
        comb_d.sample[k] = round_sat(rounded[k]);
        comb_d.erase[k]  = erase_s2_q[k];
        empty_d[k]       = empty_s2_q[k];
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

  // lanes with a scale other than one, which only an erased lane may have
  function automatic logic [LANES-1:0] scaled_lanes(input share_scale_t [LANES-1:0] scale);
    for (int unsigned k = 0; k < LANES; k++) begin
      scaled_lanes[k] = scale[k] != ScaleOne;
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
  `URN_ASSERT(scale_needs_erase_a, (scaled_lanes(lane_scale) & ~erase_s1_q) == '0)

endmodule
