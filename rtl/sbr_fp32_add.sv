// ============================================================================
// sbr_fp32_add.sv : four-stage IEEE binary32 adder, round to nearest even
// ============================================================================

module sbr_fp32_add (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic        out_valid,
    output logic [31:0] result
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int ExpW = 8;
  localparam int FracW = 23;
  localparam int SigW = FracW + 1;
  localparam int ExtW = SigW + 3;  // significand, guard, round, sticky
  localparam int SumW = ExtW + 1;
  localparam int AlignW = 5;
  localparam int CountW = 5;

  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW-1:0] ExpLastFinite = ExpMax - 1'b1;
  localparam logic [31:0] QuietNan = 32'h7FC0_0000;
  localparam logic [ExtW-1:0] LimitTop = ExtW'(1) << (ExtW - 1);

  // ==========================================================================
  // Stage 1: classify, order by exponent, align the smaller operand
  // ==========================================================================

  logic             sign_a;
  logic             sign_b;
  logic [ ExpW-1:0] exp_a;
  logic [ ExpW-1:0] exp_b;
  logic [FracW-1:0] frac_a;
  logic [FracW-1:0] frac_b;

  assign {sign_a, exp_a, frac_a} = a;
  assign {sign_b, exp_b, frac_b} = b;

  // Specials
  logic nan_a;
  logic nan_b;
  logic inf_a;
  logic inf_b;
  logic special_nan;
  logic special_inf;

  assign nan_a       = (exp_a == ExpMax) && (frac_a != '0);
  assign nan_b       = (exp_b == ExpMax) && (frac_b != '0);
  assign inf_a       = (exp_a == ExpMax) && (frac_a == '0);
  assign inf_b       = (exp_b == ExpMax) && (frac_b == '0);
  assign special_nan = nan_a || nan_b || (inf_a && inf_b && (sign_a != sign_b));
  assign special_inf = (inf_a || inf_b) && !special_nan;

  // Subnormals use exponent 1 without the hidden bit
  logic [ExpW-1:0] eff_exp_a;
  logic [ExpW-1:0] eff_exp_b;
  logic [SigW-1:0] sig_a;
  logic [SigW-1:0] sig_b;

  assign eff_exp_a = {exp_a[ExpW-1:1], exp_a[0] | (exp_a == '0)};
  assign eff_exp_b = {exp_b[ExpW-1:1], exp_b[0] | (exp_b == '0)};
  assign sig_a     = {exp_a != '0, frac_a};
  assign sig_b     = {exp_b != '0, frac_b};

  // Exponent order
  logic [    ExpW:0] diff_ab;
  logic [  ExpW-1:0] diff_ba;
  logic              b_exp_larger;
  logic [  ExpW-1:0] exp_diff;
  logic [AlignW-1:0] align;

  assign diff_ab      = {1'b0, eff_exp_a} - {1'b0, eff_exp_b};
  assign diff_ba      = eff_exp_b - eff_exp_a;
  assign b_exp_larger = diff_ab[ExpW];
  assign exp_diff     = b_exp_larger ? diff_ba : diff_ab[ExpW-1:0];
  assign align        = (exp_diff[ExpW-1:AlignW] != '0) ? '1 : exp_diff[AlignW-1:0];

  // With equal exponents the significand compare runs beside the shift and
  // only decides which side is subtracted from which.
  logic equal_swap;

  assign equal_swap = (diff_ab == '0) && (sig_b > sig_a);

  // Alignment with sticky
  logic [ExtW-1:0] big_ext;
  logic [ExtW-1:0] small_ext;
  logic [ExtW-1:0] shifted;
  logic [ExtW-1:0] lost_mask;
  logic            sticky;
  logic [ExtW-1:0] aligned;

  assign big_ext   = {b_exp_larger ? sig_b : sig_a, 3'b000};
  assign small_ext = {b_exp_larger ? sig_a : sig_b, 3'b000};
  assign shifted   = small_ext >> align;
  assign lost_mask = ~({ExtW{1'b1}} << align);
  assign sticky    = |(small_ext & lost_mask);
  assign aligned   = {shifted[ExtW-1:1], shifted[0] | sticky};

  logic            s1_valid;
  logic [ExpW-1:0] s1_exp;
  logic [ExtW-1:0] s1_minuend;
  logic [ExtW-1:0] s1_subtrahend;
  logic            s1_subtract;
  logic            s1_sign;
  logic            s1_nan;
  logic            s1_inf;

  // Stage valid flags are equal in every lane and are kept, because Yosys would
  // otherwise merge them into one flop that drives the enables of all lanes.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_exp        <= b_exp_larger ? eff_exp_b : eff_exp_a;
      s1_minuend    <= equal_swap ? small_ext : big_ext;
      s1_subtrahend <= equal_swap ? big_ext : aligned;
      s1_subtract   <= sign_a ^ sign_b;
      s1_sign       <= (b_exp_larger || equal_swap) ? sign_b : sign_a;
      s1_nan        <= special_nan;
      s1_inf        <= special_inf;
    end
  end

  // ==========================================================================
  // Stage 2: significand add or subtract
  // ==========================================================================

  // The upper half of the sum is formed for both carries out of the lower half
  // and picked by that carry, because one 28-bit chain, as synthesis maps it in
  // the full set of lanes, is too slow for the stage.
  localparam int LowW = SumW / 2;
  localparam int HighW = SumW - LowW;

  logic [ SumW-1:0] addend;
  logic [   LowW:0] low_sum;
  logic [HighW-1:0] high_sum;
  logic [HighW-1:0] high_sum_carry;
  logic [ SumW-1:0] sum;
  logic [ ExtW-1:0] limit_mask;

  assign addend = {1'b0, s1_subtrahend} ^ {SumW{s1_subtract}};
  assign low_sum = {1'b0, s1_minuend[LowW-1:0]} + {1'b0, addend[LowW-1:0]} + LowW'(s1_subtract);

  assign high_sum = {1'b0, s1_minuend[ExtW-1:LowW]} + addend[SumW-1:LowW];
  assign high_sum_carry = {1'b0, s1_minuend[ExtW-1:LowW]} + addend[SumW-1:LowW] + 1'b1;
  assign sum = {low_sum[LowW] ? high_sum_carry : high_sum, low_sum[LowW-1:0]};

  // Marks the bit that lands on the hidden position at exponent 1, so the
  // leading-zero count never drives the exponent below the subnormal range.
  assign limit_mask = LimitTop >> (s1_exp - 1'b1);

  logic            s2_valid;
  logic [SumW-1:0] s2_sum;
  logic [ExtW-1:0] s2_limit_mask;
  logic [ExpW-1:0] s2_exp;
  logic            s2_subtract;
  logic            s2_sign;
  logic            s2_nan;
  logic            s2_inf;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_sum        <= sum;
      s2_limit_mask <= limit_mask;
      s2_exp        <= s1_exp;
      s2_subtract   <= s1_subtract;
      s2_sign       <= s1_sign;
      s2_nan        <= s1_nan;
      s2_inf        <= s1_inf;
    end
  end

  // ==========================================================================
  // Stage 3: normalize
  // ==========================================================================

  // Carry out shifts right by one
  logic            carry_out;
  logic [ExtW-2:0] right_ext;
  logic [ExpW-1:0] right_exp;
  logic            overflow;

  assign carry_out = s2_sum[SumW-1];
  assign right_ext = {s2_sum[SumW-2:2], s2_sum[1] | s2_sum[0]};
  assign right_exp = s2_exp + 1'b1;
  assign overflow  = carry_out && (s2_exp == ExpLastFinite);

  // Leading-zero count limited by the exponent
  logic [  ExtW-1:0] left_in;
  logic [  ExtW-1:0] count_in;
  logic [CountW-1:0] lead_zeros;
  logic [  ExtW-1:0] left_ext;
  logic [  ExpW-1:0] left_exp;

  assign left_in  = s2_sum[ExtW-1:0];
  assign count_in = left_in | s2_limit_mask;

  always_comb begin
    lead_zeros = CountW'(ExtW);
    for (int i = 0; i < ExtW; i++) begin
      if (count_in[i]) begin
        lead_zeros = CountW'(ExtW - 1 - i);
      end
    end
  end

  assign left_ext = left_in << lead_zeros;
  assign left_exp = left_ext[ExtW-1] ? (s2_exp - ExpW'(lead_zeros)) : '0;

  // Exact cancellation
  logic zero_sum;

  assign zero_sum = (s2_sum == '0);

  logic            s3_valid;
  logic [ExtW-2:0] s3_ext;
  logic [ExpW-1:0] s3_exp;
  logic            s3_sign;
  logic            s3_nan;
  logic            s3_inf;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_ext  <= carry_out ? right_ext : left_ext[ExtW-2:0];
      s3_exp  <= carry_out ? right_exp : left_exp;
      s3_sign <= s2_sign && !(zero_sum && s2_subtract);
      s3_nan  <= s2_nan;
      s3_inf  <= s2_inf || overflow;
    end
  end

  // ==========================================================================
  // Stage 4: round and pack
  // ==========================================================================

  // The increment runs over exponent and fraction together, so a carry out of
  // the fraction moves a subnormal to exponent 1 or the largest finite to inf.
  // The hidden bit is dropped after stage 3 because the exponent field already
  // tells normal from subnormal.
  logic        round_up;
  logic [30:0] rounded;

  assign round_up = s3_ext[2] && (s3_ext[1] || s3_ext[0] || s3_ext[3]);
  assign rounded  = {s3_exp, s3_ext[ExtW-2:3]} + 31'(round_up);

  logic [31:0] packed_result;

  always_comb begin
    if (s3_nan) begin
      packed_result = QuietNan;
    end else if (s3_inf) begin
      packed_result = {s3_sign, ExpMax, {FracW{1'b0}}};
    end else begin
      packed_result = {s3_sign, rounded};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      result <= packed_result;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic value_is_nan(logic [30:0] value);
    return (value[30:23] == ExpMax) && (value[22:0] != '0);
  endfunction


  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({a, b}));

  // Edges since reset, so that no $past reaches back across a short reset
  logic [4-1:0] past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[4-2:0], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid[3] && $past(
      in_valid, 4
  ) |-> out_valid);

  a_no_spurious_valid :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid[3] && out_valid |-> $past(
      in_valid, 4
  ));

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && value_is_nan(
      result[30:0]
  ) |-> result == QuietNan);
`endif

endmodule
