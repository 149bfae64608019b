// Radix-4 early-out divider with write-slot claim, one divide at a time.
module rn_div
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,

    input logic     mdu_div_valid_ex,     // a divide in EX, live or not, loads the data flops
    input logic     mdu_div_start_ex,
    input logic     mdu_div_kill_ex,      // the start clears no data enable
    input thread_t  mdu_div_thread_ex,
    input uop_e     mdu_div_uop_ex,
    input logic     mdu_div_word_ex,
    input logic     mdu_div_signed_ex,
    input xdata_t   mdu_div_src1_ex,
    input xdata_t   mdu_div_src2_ex,
    input preg_t    mdu_div_dest_tag_ex,
    input rob_idx_t mdu_div_rob_idx_ex,
    input ent_idx_t mdu_div_idx_ex,
    input logic     mdu_div_part_ex,
    input br_mask_t mdu_div_br_mask_ex,
    input logic     mdu_div_mcheck_ex,

    input  logic        [WBS_SLOTS-1:0] wbs_div_slot_busy,
    output slot_claim_t                 div_wbs_claim,
    input  logic                        mdu_div_slot_taken,  // a corrected multiply takes the claim
    output slot_claim_t                 div_mdu_slot_held,
    output slot_claim_t                 div_mdu_slot_free,

    output logic     div_mdu_busy,
    output logic     div_mdu_launch,
    output logic     div_mdu_last,
    output logic     div_mdu_dead,      // launch and last stand only while this is low
    output preg_t    div_mdu_dest_tag,
    output rob_idx_t div_mdu_rob_idx,
    output ent_idx_t div_mdu_idx,
    output logic     div_mdu_part,
    output thread_t  div_mdu_thread,
    output br_mask_t div_mdu_br_mask,
    output logic     div_mdu_mcheck,
    output xdata_t   div_mdu_result
);

  localparam int WordW = 32;
  localparam int DigitCount = XLEN / 2;
  localparam int DigitCountW = $clog2(DigitCount + 1);
  localparam int RemW = XLEN + 2;  // partial remainder shifted by one digit
  localparam int ReadyW = $clog2(DigitCount + 4);
  localparam int MinClaimOfs = 3;
  localparam int MaxNearOfs = 5;
  localparam int FarClaimOfs = 8;

  // Two's complement when asked. The carry of the increment is a prefix OR of
  // the lower bits, built in log2(XLEN) levels so that it does not ripple.
  function automatic xdata_t negate_if(xdata_t value, logic negate);
    xdata_t lower_any;
    lower_any = value;
    for (int span = 1; span < XLEN; span = span * 2) begin
      lower_any = lower_any | (lower_any << span);
    end
    return negate ? (value ^ {lower_any[XLEN-2:0], 1'b0}) : value;
  endfunction

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_ITER,
    DIV_FIX,
    DIV_HOLD
  } div_state_e;

  typedef struct packed {
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    ent_idx_t idx;
    logic     part;
    thread_t  thread;
    logic     mcheck;
    logic     is_rem;
    logic     is_word;
    logic     quotient_neg;
    logic     remainder_neg;
  } div_info_t;

  div_state_e                   state_q;
  div_state_e                   state_d;
  div_info_t                    info_q;
  br_mask_t                     br_mask_q;
  logic                         dead;

  logic                         is_word_ex;
  logic                         is_signed_ex;
  xdata_t                       dividend_ex;
  xdata_t                       divisor_ex;
  logic                         dividend_neg_ex;
  logic                         divisor_neg_ex;

  xdata_t                       shift_q;  // dividend bits, quotient digits enter at the bottom
  xdata_t                       divisor_q;
  logic       [       RemW-1:0] divisor3_q;
  xdata_t                       remainder_q;
  logic       [DigitCountW-1:0] count_q;
  xdata_t                       result_q;
  logic                         take_rem_q;  // fix-up flags, set in PREP
  logic                         negate_q;
  logic                         sign_word_q;
  logic                         force_ones_q;
  logic                         force_zero_q;

  logic       [DigitCountW-1:0] lead_digits;
  logic       [DigitCountW-1:0] digits_prep;
  xdata_t                       shift_prep;
  logic       [       RemW-1:0] partial;
  logic       [       RemW-1:0] less_one;
  logic       [       RemW-1:0] less_two;
  logic       [       RemW-1:0] less_three;
  logic                         fits_one;
  logic                         fits_two;
  logic                         fits_three;
  logic       [       RemW-1:0] divisor3;
  logic                         unused_carry;
  logic       [            5:0] unused_trial_high;  // a remainder below the divisor fits in XLEN
  logic       [            1:0] digit;
  xdata_t                       remainder_next;
  xdata_t                       result_magnitude;
  logic                         result_neg;
  xdata_t                       result_fix;

  logic                         claimed_q;
  logic       [  WBS_OFS_W-1:0] slot_in_q;  // cycles from now to the claimed R1 slot
  logic       [     ReadyW-1:0] ready_in_q;  // cycles from now to the earliest usable slot
  logic       [     ReadyW-1:0] ready_in;
  logic       [     ReadyW-1:0] want_ofs;
  logic                         claim_ok;
  logic       [  WBS_OFS_W-1:0] claim_ofs;
  logic                         launch_near;

  // OPERANDS IN EX
  assign is_word_ex   = mdu_div_word_ex;
  assign is_signed_ex = mdu_div_signed_ex;

  always_comb begin
    dividend_ex = mdu_div_src1_ex;
    divisor_ex  = mdu_div_src2_ex;
    if (is_word_ex) begin
      dividend_ex = {
        {(XLEN - WordW) {is_signed_ex && mdu_div_src1_ex[WordW-1]}}, mdu_div_src1_ex[WordW-1:0]
      };
      divisor_ex = {
        {(XLEN - WordW) {is_signed_ex && mdu_div_src2_ex[WordW-1]}}, mdu_div_src2_ex[WordW-1:0]
      };
    end
  end

  assign dividend_neg_ex = is_signed_ex && dividend_ex[XLEN-1];
  assign divisor_neg_ex = is_signed_ex && divisor_ex[XLEN-1];

  // KILL AND FLUSH
  assign dead = thread_flushed(
      rob_all_flush, info_q.thread
  ) || br_killed(
      br_mask_q, rcv_all_kill_mask
  );

  // STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DIV_IDLE: if (mdu_div_start_ex && !mdu_div_kill_ex) state_d = DIV_PREP;
      DIV_PREP: state_d = (digits_prep == '0) ? DIV_FIX : DIV_ITER;
      DIV_ITER: if (count_q == DigitCountW'(1)) state_d = DIV_FIX;
      DIV_FIX:  state_d = DIV_HOLD;
      DIV_HOLD: ;
      default:  state_d = DIV_IDLE;
    endcase
    if (state_q != DIV_IDLE && (dead || div_mdu_last)) state_d = DIV_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= DIV_IDLE;
    else state_q <= state_d;
  end

  // OP RECORD
  always_ff @(posedge clk) begin
    if (mdu_div_valid_ex && state_q == DIV_IDLE) begin
      info_q.dest_tag      <= mdu_div_dest_tag_ex;
      info_q.rob_idx       <= mdu_div_rob_idx_ex;
      info_q.idx           <= mdu_div_idx_ex;
      info_q.part          <= mdu_div_part_ex;
      info_q.thread        <= mdu_div_thread_ex;
      info_q.mcheck        <= mdu_div_mcheck_ex;
      info_q.is_rem        <= mdu_div_uop_ex inside {UOP_REM, UOP_REMU, UOP_REMW, UOP_REMUW};
      info_q.is_word       <= is_word_ex;
      info_q.quotient_neg  <= dividend_neg_ex ^ divisor_neg_ex;
      info_q.remainder_neg <= dividend_neg_ex;
    end
  end

  always_ff @(posedge clk) begin
    if (mdu_div_valid_ex && state_q == DIV_IDLE) begin
      br_mask_q <= br_cleared(mdu_div_br_mask_ex, rcv_all_clear_mask);
    end else if (state_q != DIV_IDLE) begin
      br_mask_q <= br_cleared(br_mask_q, rcv_all_clear_mask);
    end
  end

  // PREP: LEADING ZERO DIGITS, THREE TIMES THE DIVISOR
  always_comb begin
    lead_digits = DigitCountW'(DigitCount);
    for (int pair = 0; pair < DigitCount; pair++) begin
      if (shift_q[2*pair+:2] != 2'b00) lead_digits = DigitCountW'(DigitCount - 1 - pair);
    end
  end

  assign digits_prep = DigitCountW'(DigitCount) - lead_digits;
  assign shift_prep  = shift_q << {lead_digits, 1'b0};

  rn_adder #(
      .WIDTH(RemW)
  ) u_divisor3 (
      .a        ({2'b00, divisor_q}),
      .b        ({1'b0, divisor_q, 1'b0}),
      .carry_in (1'b0),
      .sum      (divisor3),
      .carry_out(unused_carry)
  );

  // ITERATION: ONE RADIX-4 DIGIT
  // The three trial subtractions are prefix adders on the inverted multiple.
  // A carry out means no borrow, so the partial remainder is at least that multiple.
  assign partial = {remainder_q, shift_q[XLEN-1-:2]};

  rn_adder #(
      .WIDTH(RemW)
  ) u_less_one (
      .a        (partial),
      .b        (~{2'b00, divisor_q}),
      .carry_in (1'b1),
      .sum      (less_one),
      .carry_out(fits_one)
  );

  rn_adder #(
      .WIDTH(RemW)
  ) u_less_two (
      .a        (partial),
      .b        (~{1'b0, divisor_q, 1'b0}),
      .carry_in (1'b1),
      .sum      (less_two),
      .carry_out(fits_two)
  );

  rn_adder #(
      .WIDTH(RemW)
  ) u_less_three (
      .a        (partial),
      .b        (~divisor3_q),
      .carry_in (1'b1),
      .sum      (less_three),
      .carry_out(fits_three)
  );

  assign unused_trial_high = {
    less_one[RemW-1:XLEN], less_two[RemW-1:XLEN], less_three[RemW-1:XLEN]
  };

  always_comb begin
    if (fits_three) begin
      digit          = 2'd3;
      remainder_next = less_three[XLEN-1:0];
    end else if (fits_two) begin
      digit          = 2'd2;
      remainder_next = less_two[XLEN-1:0];
    end else if (fits_one) begin
      digit          = 2'd1;
      remainder_next = less_one[XLEN-1:0];
    end else begin
      digit          = 2'd0;
      remainder_next = partial[XLEN-1:0];
    end
  end

  // FIX: SIGNS, DIVIDE BY ZERO, WORD RESULTS
  // Overflow needs no case of its own: the magnitudes give a quotient of
  // 2^63 (2^31 for W forms), which reads back as the dividend.
  // Every choice that the op and divisor fix is made in PREP, so FIX holds
  // only the select, the negate and the final force. A W form has a
  // magnitude below 2^32, so a negated one is already sign-extended, and
  // an unnegated one copies its bit 31 straight from the register.
  always_ff @(posedge clk) begin
    if (state_q == DIV_PREP) begin
      take_rem_q <= info_q.is_rem;
      negate_q <= info_q.is_rem ? info_q.remainder_neg : info_q.quotient_neg;
      sign_word_q  <= info_q.is_word && !(info_q.is_rem ? info_q.remainder_neg : info_q.quotient_neg);
      force_ones_q <= !info_q.is_rem && (divisor_q == '0) && !info_q.mcheck;
      force_zero_q <= info_q.mcheck;
    end
  end

  always_comb begin
    result_magnitude = take_rem_q ? remainder_q : shift_q;
    result_neg = negate_q;
    result_fix = negate_if(result_magnitude, result_neg);
    if (sign_word_q) result_fix[XLEN-1:WordW] = {(XLEN - WordW) {result_magnitude[WordW-1]}};
    if (force_ones_q) result_fix = '1;
    if (force_zero_q) result_fix = '0;
  end

  // DATAPATH REGISTERS
  always_ff @(posedge clk) begin
    unique case (state_q)
      DIV_IDLE: begin
        if (mdu_div_valid_ex) begin
          shift_q   <= negate_if(dividend_ex, dividend_neg_ex);
          divisor_q <= negate_if(divisor_ex, divisor_neg_ex);
        end
      end
      DIV_PREP: begin
        shift_q     <= shift_prep;
        divisor3_q  <= divisor3;
        remainder_q <= '0;
        count_q     <= digits_prep;
      end
      DIV_ITER: begin
        shift_q     <= {shift_q[XLEN-3:0], digit};
        remainder_q <= remainder_next;
        count_q     <= count_q - DigitCountW'(1);
      end
      DIV_FIX: result_q <= result_fix;
      default: ;
    endcase
  end

  // SLOT CLAIM
  // The earliest slot is three cycles past the last iteration. A claim
  // takes the first free slot from that point up to five cycles ahead, or
  // else eight or more cycles ahead, which no multiply holds yet. Six and
  // seven cycles ahead are never claimed, because a plain or a corrected
  // multiply selected now may be taking them in the same cycle.
  assign ready_in = (state_q == DIV_PREP) ? ReadyW'(digits_prep) + ReadyW'(MinClaimOfs) : ready_in_q;
  assign want_ofs = (ready_in < ReadyW'(MinClaimOfs)) ? ReadyW'(MinClaimOfs) : ready_in;

  always_comb begin
    claim_ok  = 1'b0;
    claim_ofs = '0;
    if (want_ofs <= ReadyW'(MaxNearOfs)) begin
      for (int ofs = MaxNearOfs; ofs >= MinClaimOfs; ofs--) begin
        if (ofs >= int'(want_ofs) && !wbs_div_slot_busy[ofs]) begin
          claim_ok  = 1'b1;
          claim_ofs = WBS_OFS_W'(ofs);
        end
      end
      if (!claim_ok && !wbs_div_slot_busy[FarClaimOfs]) begin
        claim_ok  = 1'b1;
        claim_ofs = WBS_OFS_W'(FarClaimOfs);
      end
    end else if (want_ofs >= ReadyW'(FarClaimOfs) && want_ofs < ReadyW'(WBS_SLOTS)) begin
      claim_ok  = !wbs_div_slot_busy[want_ofs[WBS_OFS_W-1:0]];
      claim_ofs = want_ofs[WBS_OFS_W-1:0];
    end
  end

  assign div_wbs_claim.valid  = (state_q != DIV_IDLE) && !claimed_q && !dead && claim_ok;
  assign div_wbs_claim.offset = claim_ofs;

  // A corrected multiply may take a far claim while it is seven cycles ahead.
  // The result is held and the tag not yet launched, so the divider claims again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q <= 1'b0;
    end else if (state_d == DIV_IDLE) begin
      claimed_q <= 1'b0;
    end else if (div_wbs_claim.valid) begin
      claimed_q <= 1'b1;
    end else if (mdu_div_slot_taken) begin
      claimed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (div_wbs_claim.valid) slot_in_q <= claim_ofs - WBS_OFS_W'(1);
    else if (claimed_q) slot_in_q <= slot_in_q - WBS_OFS_W'(1);
  end

  always_ff @(posedge clk) begin
    if (state_q == DIV_PREP || ready_in_q != '0) ready_in_q <= ready_in - ReadyW'(1);
  end

  // LAUNCH AND LAST CYCLE
  // The launch is three cycles before the R1 slot, so a claim three cycles
  // ahead launches in its own cycle. That claim is made exactly when the
  // earliest slot is three cycles ahead and free, which the launch tests
  // directly rather than waiting for the claim's choice of slot. Both leave
  // the kill and flush to the port, which keeps them off the data enables.
  assign launch_near = (state_q == DIV_PREP) ? (lead_digits == DigitCountW'(DigitCount)) :
      (ready_in_q <= ReadyW'(MinClaimOfs));
  assign div_mdu_launch = ((state_q != DIV_IDLE) && !claimed_q && launch_near &&
      !wbs_div_slot_busy[MinClaimOfs]) || (claimed_q && slot_in_q == WBS_OFS_W'(MinClaimOfs));
  assign div_mdu_last = claimed_q && (slot_in_q == WBS_OFS_W'(1));
  assign div_mdu_dead = dead;

  // HELD SLOT AND GIVE-BACK
  assign div_mdu_slot_held.valid = claimed_q;
  assign div_mdu_slot_held.offset = slot_in_q;

  assign div_mdu_slot_free.valid = dead && claimed_q && !mdu_div_slot_taken;
  assign div_mdu_slot_free.offset = slot_in_q;

  // OUTPUTS
  assign div_mdu_busy = state_q != DIV_IDLE;
  assign div_mdu_dest_tag = info_q.dest_tag;
  assign div_mdu_rob_idx = info_q.rob_idx;
  assign div_mdu_idx = info_q.idx;
  assign div_mdu_part = info_q.part;
  assign div_mdu_thread = info_q.thread;
  assign div_mdu_br_mask = br_cleared(br_mask_q, rcv_all_clear_mask);
  assign div_mdu_mcheck = info_q.mcheck;
  assign div_mdu_result = result_q;

endmodule
