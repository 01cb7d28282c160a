package jt_dec_model_pkg;
  import jt_pkg::*;

  localparam int WIDE_W = 128;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef struct {
    wide_t committed;
    wide_t excess;
    logic [STAMP_W-1:0] stamp;
  } bucket_state_t;

  // What the model saw while it worked, for the coverage tally
  typedef struct {
    wide_t committed_credit;
    wide_t excess_credit;
    wide_t overflow;
    wide_t committed_accrued;  // before any cap
    wide_t excess_accrued;
    wide_t cost;
    logic  committed_capped;
    logic  excess_capped;
    logic  committed_holds;
    logic  excess_holds;
  } trace_t;

  localparam wide_t CREDIT_LIMIT = (wide_t'(1) << CREDIT_W) - 1;

  function automatic wide_t cap_of(logic [BURST_W-1:0] burst);
    return wide_t'(burst) << FRAC_W;
  endfunction

  function automatic wide_t min_of(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic wide_t credit_of(logic [STAMP_W-1:0] elapsed, rate_t rate);
    wide_t credit;
    credit = wide_t'(elapsed) * wide_t'(rate.mant);
    for (int i = 0; i < int'(rate.expo); i++) begin
      credit = credit * 2;
    end
    return min_of(credit, CREDIT_LIMIT);
  endfunction

  function automatic logic [STAMP_W-1:0] elapsed_of(logic [STAMP_W-1:0] now,
                                                    logic [STAMP_W-1:0] then_, int time_w);
    longint unsigned wrap;
    wrap = longint'(1) << time_w;
    return STAMP_W'((longint'(now) + wrap - longint'(then_)) % wrap);
  endfunction

  // Adjusted length, as the intake forms it
  function automatic logic [ADJ_LENGTH_W-1:0] adjusted_length_of(logic [LENGTH_W-1:0] length,
                                                                 profile_t profile);
    int sum;
    sum = int'(length) + int'(profile.length_adjust);
    return (sum < 0) ? '0 : ADJ_LENGTH_W'(sum);
  endfunction

  function automatic wide_t cost_of(logic [ADJ_LENGTH_W-1:0] adjusted_length, profile_t profile);
    return profile.packet_mode ? (wide_t'(1) << FRAC_W) : (wide_t'(adjusted_length) << FRAC_W);
  endfunction

  // Accrual table: srTCM, trTCM and RFC 4115
  function automatic void accrue(ref bucket_state_t state, input profile_t profile,
                                 input logic [STAMP_W-1:0] stamp, input int time_w,
                                 ref trace_t trace);
    logic [STAMP_W-1:0] elapsed;
    wide_t committed_cap;
    wide_t excess_cap;
    wide_t sum;

    elapsed = elapsed_of(stamp, state.stamp, time_w);
    committed_cap = cap_of(profile.cbs);
    excess_cap = cap_of(profile.ebs);
    trace.committed_credit = credit_of(elapsed, profile.cir);
    trace.excess_credit = (profile.mode == MODE_SRTCM) ? '0 : credit_of(elapsed, profile.eir);

    sum = state.committed + trace.committed_credit;
    trace.committed_accrued = sum;
    trace.overflow = (sum > committed_cap) ? sum - committed_cap : '0;
    trace.committed_capped = sum >= committed_cap;
    state.committed = min_of(sum, committed_cap);

    case (profile.mode)
      MODE_SRTCM: sum = state.excess + trace.overflow;
      MODE_TRTCM: sum = state.excess + trace.excess_credit;
      default: sum = state.excess + trace.excess_credit + (profile.couple ? trace.overflow : '0);
    endcase
    trace.excess_accrued = sum;
    trace.excess_capped = sum >= excess_cap;
    state.excess = min_of(sum, excess_cap);
    state.stamp = stamp;
  endfunction

  // Decision table, with the debit of the chosen color
  function automatic color_e decide(ref bucket_state_t state, input profile_t profile,
                                    input color_e precolor, input wide_t cost, ref trace_t trace);
    logic pre_green;
    logic pre_red;
    logic green_ok;
    logic yellow_ok;

    pre_green = precolor == COLOR_GREEN;
    pre_red = precolor != COLOR_GREEN && precolor != COLOR_YELLOW;
    green_ok = !profile.color_aware || pre_green;
    yellow_ok = !profile.color_aware || !pre_red;
    trace.cost = cost;
    trace.committed_holds = state.committed >= cost;
    trace.excess_holds = state.excess >= cost;

    if (profile.mode == MODE_TRTCM) begin
      if (state.excess >= cost && state.committed >= cost && green_ok) begin
        state.committed -= cost;
        state.excess -= cost;
        return COLOR_GREEN;
      end
      if (state.excess >= cost && yellow_ok) begin
        state.excess -= cost;
        return COLOR_YELLOW;
      end
      return COLOR_RED;
    end

    if (state.committed >= cost && green_ok) begin
      state.committed -= cost;
      return COLOR_GREEN;
    end
    if (state.excess >= cost && yellow_ok) begin
      state.excess -= cost;
      return COLOR_YELLOW;
    end
    return COLOR_RED;
  endfunction

  // Commit: accrue with the old profile, then clamp to the new caps or fill them
  function automatic void commit(
      ref bucket_state_t state, input profile_t old_profile, input profile_t new_profile,
      input logic init, input logic [STAMP_W-1:0] stamp, input int time_w, ref trace_t trace);
    accrue(state, old_profile, stamp, time_w, trace);
    if (init) begin
      state.committed = cap_of(new_profile.cbs);
      state.excess = cap_of(new_profile.ebs);
    end else begin
      state.committed = min_of(state.committed, cap_of(new_profile.cbs));
      state.excess = min_of(state.excess, cap_of(new_profile.ebs));
    end
  endfunction

  function automatic color_e delivered(color_e color);
    return (color == COLOR_GREEN || color == COLOR_YELLOW) ? color : COLOR_RED;
  endfunction

  // Action table
  function automatic void act(input profile_t profile, input color_e meter_color,
                              input color_e precolor, output color_e color, output logic drop);
    action_e action;
    case (meter_color)
      COLOR_GREEN: action = profile.action_green;
      COLOR_YELLOW: action = profile.action_yellow;
      default: action = profile.action_red;
    endcase
    drop  = action == ACTION_DROP;
    color = (action == ACTION_REMARK || action == ACTION_DROP) ? meter_color : delivered(precolor);
  endfunction

endpackage
