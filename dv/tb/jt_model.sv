// Reference model of the meters, with exact wide-integer bucket arithmetic.

typedef bit [127:0] jt_wide_t;

localparam int JT_MODE_SRTCM = 0;
localparam int JT_MODE_TRTCM = 1;
localparam int JT_MODE_RFC4115 = 2;

localparam int JT_GREEN = 0;
localparam int JT_YELLOW = 1;
localparam int JT_RED = 2;

localparam int JT_ACTION_PASS = 0;
localparam int JT_ACTION_REMARK = 1;
localparam int JT_ACTION_DROP = 2;

localparam int JT_FRACTION_BITS = 36;
localparam jt_wide_t JT_CREDIT_MAX = (jt_wide_t'(1) << 61) - 1;

class jt_profile;
  int unsigned mode;
  bit          couple;
  bit          color_aware;
  bit          packet_mode;
  int unsigned action        [3];  // by meter color
  int          length_adjust;
  int unsigned cir_mant;
  int unsigned cir_exp;
  int unsigned eir_mant;
  int unsigned eir_exp;
  int unsigned cbs;
  int unsigned ebs;

  // REGISTER WORDS
  function bit [31:0] mode_word();
    bit [31:0] word = '0;
    word[1:0]   = mode[1:0];
    word[2]     = couple;
    word[3]     = color_aware;
    word[4]     = packet_mode;
    word[9:8]   = action[JT_GREEN][1:0];
    word[11:10] = action[JT_YELLOW][1:0];
    word[13:12] = action[JT_RED][1:0];
    word[21:16] = length_adjust[5:0];
    return word;
  endfunction

  static function bit [31:0] rate_word(int unsigned mant, int unsigned exponent);
    bit [31:0] word = '0;
    word[17:0]  = mant[17:0];
    word[28:24] = exponent[4:0];
    return word;
  endfunction

  function bit [31:0] cir_word();
    return rate_word(cir_mant, cir_exp);
  endfunction

  function bit [31:0] eir_word();
    return rate_word(eir_mant, eir_exp);
  endfunction

  function void set_words(bit [31:0] mode_value, bit [31:0] cir_value, bit [31:0] eir_value,
                          bit [31:0] cbs_value, bit [31:0] ebs_value);
    mode              = mode_value[1:0];
    couple            = mode_value[2];
    color_aware       = mode_value[3];
    packet_mode       = mode_value[4];
    action[JT_GREEN]  = mode_value[9:8];
    action[JT_YELLOW] = mode_value[11:10];
    action[JT_RED]    = mode_value[13:12];
    length_adjust     = $signed(mode_value[21:16]);
    cir_mant          = cir_value[17:0];
    cir_exp           = cir_value[28:24];
    eir_mant          = eir_value[17:0];
    eir_exp           = eir_value[28:24];
    cbs               = cbs_value[23:0];
    ebs               = ebs_value[23:0];
  endfunction

  function jt_profile copy();
    jt_profile other = new();
    other.set_words(mode_word(), cir_word(), eir_word(), cbs, ebs);
    return other;
  endfunction

  function bit same_as(jt_profile other);
    return mode_word() == other.mode_word() && cir_word() == other.cir_word() &&
        eir_word() == other.eir_word() && cbs == other.cbs && ebs == other.ebs;
  endfunction

  function string describe();
    return $sformatf(
        "mode %0d couple %0d aware %0d packet %0d actions %0d/%0d/%0d adjust %0d cir %0d<<%0d eir %0d<<%0d cbs %0d ebs %0d",
        mode,
        couple,
        color_aware,
        packet_mode,
        action[0],
        action[1],
        action[2],
        length_adjust,
        cir_mant,
        cir_exp,
        eir_mant,
        eir_exp,
        cbs,
        ebs
    );
  endfunction

  // RANDOM PROFILES
  static function void random_rate(output int unsigned mant, output int unsigned exponent);
    int pick = $urandom_range(99);
    if (pick < 5) begin
      mant = 0;
      exponent = $urandom_range(31);
    end else if (pick < 10) begin
      mant = $urandom_range(262143, 200000);
      exponent = $urandom_range(31, 28);
    end else begin
      mant = $urandom_range(262143, 1);
      exponent = $urandom_range(30, 10);
    end
  endfunction

  static function int unsigned random_burst();
    int pick = $urandom_range(99);
    if (pick < 5) return 0;
    if (pick < 10) return 24'hFFFFFF;
    if (pick < 40) return $urandom_range(2000, 1);
    if (pick < 80) return $urandom_range(65535, 2000);
    return $urandom_range(24'hFFFFFF, 65536);
  endfunction

  static function jt_profile random(int mode = -1);
    jt_profile profile = new();
    profile.mode = (mode < 0) ? $urandom_range(2) : mode;
    profile.couple = $urandom_range(1);
    profile.color_aware = $urandom_range(1);
    profile.packet_mode = ($urandom_range(9) == 0);
    foreach (profile.action[color]) profile.action[color] = $urandom_range(2);
    profile.length_adjust = ($urandom_range(3) == 0) ? int'($urandom_range(63)) - 32 : 0;
    random_rate(profile.cir_mant, profile.cir_exp);
    random_rate(profile.eir_mant, profile.eir_exp);
    profile.cbs = random_burst();
    profile.ebs = random_burst();
    return profile;
  endfunction
endclass

class jt_meter_state;
  jt_profile              profile;
  bit              [59:0] committed;
  bit              [59:0] excess;
  longint unsigned        update_cycle;
  bit              [31:0] update_time;
  bit              [31:0] packets                                                          [3];
  bit              [39:0] bytes                                                            [3];
  jt_wide_t               committed_credit;  // sum of CIR credits since the last commit
  bit                     committed_capped;  // the committed bucket lost credit to its cap

  function new();
    profile = new();
  endfunction

  function jt_meter_state copy();
    jt_meter_state other = new();
    other.profile = profile.copy();
    other.committed = committed;
    other.excess = excess;
    other.update_cycle = update_cycle;
    other.update_time = update_time;
    other.packets = packets;
    other.bytes = bytes;
    other.committed_credit = committed_credit;
    other.committed_capped = committed_capped;
    return other;
  endfunction
endclass

class jt_model;
  int            time_width;
  jt_meter_state meters[int];
  jt_meter_state init_state;

  function new(int time_width);
    this.time_width = time_width;
    init_state = new();
  endfunction

  // Every meter reads as zero after init, so meters are created on first use.
  function void reset();
    meters.delete();
  endfunction

  function jt_meter_state state(int meter);
    if (!meters.exists(meter)) meters[meter] = init_state.copy();
    return meters[meter];
  endfunction

  static function jt_wide_t cap(int unsigned burst);
    return jt_wide_t'(burst) << JT_FRACTION_BITS;
  endfunction

  static function jt_wide_t credit(longint unsigned elapsed, int unsigned mant,
                                   int unsigned exponent);
    jt_wide_t product = (jt_wide_t'(elapsed) * jt_wide_t'(mant)) << exponent;
    return (product > JT_CREDIT_MAX) ? JT_CREDIT_MAX : product;
  endfunction

  static function jt_wide_t min_wide(jt_wide_t a, jt_wide_t b);
    return (a < b) ? a : b;
  endfunction

  // Elapsed time is taken from the op cycles, so an op long after the last one sees its whole
  // interval. The design sees the same total through its sweeps.
  static function void accrue(jt_meter_state meter, longint unsigned cycle, bit [31:0] timestamp);
    jt_profile profile = meter.profile;
    longint unsigned elapsed = cycle - meter.update_cycle;
    jt_wide_t committed_cap = cap(profile.cbs);
    jt_wide_t excess_cap = cap(profile.ebs);
    jt_wide_t committed_credit = credit(elapsed, profile.cir_mant, profile.cir_exp);
    jt_wide_t excess_credit = credit(elapsed, profile.eir_mant, profile.eir_exp);
    jt_wide_t committed_sum = jt_wide_t'(meter.committed) + committed_credit;
    jt_wide_t overflow = (committed_sum > committed_cap) ? committed_sum - committed_cap : 0;
    jt_wide_t excess_sum;

    case (profile.mode)
      JT_MODE_SRTCM: excess_sum = jt_wide_t'(meter.excess) + overflow;
      JT_MODE_TRTCM: excess_sum = jt_wide_t'(meter.excess) + excess_credit;
      default:
      excess_sum = jt_wide_t'(meter.excess) + excess_credit + (profile.couple ? overflow : 0);
    endcase

    meter.committed_credit += committed_credit;
    if (overflow != 0) meter.committed_capped = 1;
    meter.committed = min_wide(committed_sum, committed_cap);
    meter.excess = min_wide(excess_sum, excess_cap);
    meter.update_cycle = cycle;
    meter.update_time = timestamp;
  endfunction

  static function int adjusted_length(jt_profile profile, int length);
    int adjusted = length + profile.length_adjust;
    return (adjusted < 0) ? 0 : adjusted;
  endfunction

  // PACKET OP
  function void packet(int meter, longint unsigned cycle, bit [31:0] timestamp, int length,
                       int precolor, output int meter_color, output int color, output bit drop);
    jt_meter_state state = this.state(meter);
    jt_profile profile = state.profile;
    int adjusted = adjusted_length(profile, length);
    jt_wide_t cost = profile.packet_mode ? (jt_wide_t'(1) << JT_FRACTION_BITS) :
        (jt_wide_t'(adjusted) << JT_FRACTION_BITS);
    int seen_precolor = profile.color_aware ? ((precolor == 3) ? JT_RED : precolor) : JT_GREEN;
    bit committed_fits;
    bit excess_fits;

    accrue(state, cycle, timestamp);
    committed_fits = jt_wide_t'(state.committed) >= cost;
    excess_fits = jt_wide_t'(state.excess) >= cost;

    if (profile.mode == JT_MODE_TRTCM) begin
      if (excess_fits && committed_fits && seen_precolor == JT_GREEN) begin
        meter_color = JT_GREEN;
        state.committed -= cost[59:0];
        state.excess -= cost[59:0];
      end else if (excess_fits && seen_precolor != JT_RED) begin
        meter_color = JT_YELLOW;
        state.excess -= cost[59:0];
      end else begin
        meter_color = JT_RED;
      end
    end else begin
      if (committed_fits && seen_precolor == JT_GREEN) begin
        meter_color = JT_GREEN;
        state.committed -= cost[59:0];
      end else if (excess_fits && seen_precolor != JT_RED) begin
        meter_color = JT_YELLOW;
        state.excess -= cost[59:0];
      end else begin
        meter_color = JT_RED;
      end
    end

    state.packets[meter_color] += 1;
    state.bytes[meter_color] += 40'(adjusted);

    case (profile.action[meter_color])
      JT_ACTION_PASS: begin
        color = (precolor == 3) ? JT_RED : precolor;
        drop  = 0;
      end
      JT_ACTION_REMARK: begin
        color = meter_color;
        drop  = 0;
      end
      default: begin
        color = meter_color;
        drop  = 1;
      end
    endcase
  endfunction

  // HOST OPS
  function void commit(int meter, longint unsigned cycle, bit [31:0] timestamp, jt_profile profile,
                       bit init);
    jt_meter_state state = this.state(meter);
    accrue(state, cycle, timestamp);
    state.profile = profile.copy();
    if (init) begin
      state.committed = cap(profile.cbs);
      state.excess = cap(profile.ebs);
    end else begin
      state.committed = min_wide(jt_wide_t'(state.committed), cap(profile.cbs));
      state.excess = min_wide(jt_wide_t'(state.excess), cap(profile.ebs));
    end
    state.committed_credit = 0;
    state.committed_capped = 0;
  endfunction

  // A snapshot changes no verdict, so it is applied to a copy.
  function jt_meter_state snapshot(int meter, longint unsigned cycle, bit [31:0] timestamp);
    jt_meter_state view = state(meter).copy();
    accrue(view, cycle, timestamp);
    return view;
  endfunction

  function void count_read(int meter, bit clear, output bit [31:0] packets[3],
                           output bit [39:0] bytes[3]);
    jt_meter_state state = this.state(meter);
    packets = state.packets;
    bytes   = state.bytes;
    if (clear) begin
      foreach (state.packets[color]) begin
        state.packets[color] = 0;
        state.bytes[color]   = 0;
      end
    end
  endfunction

  // Counter values loaded into the design behind the host port, with no op of the meter pending.
  function void preload_counts(int meter, bit [31:0] packets[3], bit [39:0] bytes[3]);
    jt_meter_state state = this.state(meter);
    state.packets = packets;
    state.bytes   = bytes;
  endfunction
endclass
