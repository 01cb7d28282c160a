// Directed checks of the reference model against values worked out by hand.

class jt_model_check;

  jt_model model;
  int      errors;

  function jt_profile make_profile(int mode, bit couple, bit color_aware, int cbs, int ebs);
    jt_profile profile = new();
    profile.mode = mode;
    profile.couple = couple;
    profile.color_aware = color_aware;
    foreach (profile.action[color]) profile.action[color] = JT_ACTION_REMARK;
    profile.cbs = cbs;
    profile.ebs = ebs;
    return profile;
  endfunction

  // One byte per clock is 2^36 units, which is 32 << 31.
  static function void one_byte_per_clock(output int unsigned mant, output int unsigned exponent);
    mant = 32;
    exponent = 31;
  endfunction

  function void expect_packet(int meter, longint unsigned cycle, int length, int precolor,
                              int expected, string what);
    int meter_color;
    int color;
    bit drop;
    model.packet(meter, cycle, 32'(cycle), length, precolor, meter_color, color, drop);
    if (meter_color != expected) begin
      errors++;
      $error("%s: color %0d, by hand %0d", what, meter_color, expected);
    end
  endfunction

  function void expect_buckets(int meter, longint unsigned cycle, longint committed, longint excess,
                               string what);
    jt_meter_state view = model.snapshot(meter, cycle, 32'(cycle));
    if (view.committed != 60'(committed) << 36 || view.excess != 60'(excess) << 36) begin
      errors++;
      $error("%s: buckets %0d and %0d units, by hand %0d and %0d bytes", what, view.committed,
             view.excess, committed, excess);
    end
  endfunction

  // Returns the number of mismatches.
  function int run();
    jt_profile profile;
    model   = new(32);
    errors  = 0;

    // SRTCM
    profile = make_profile(JT_MODE_SRTCM, 0, 0, 1000, 2000);
    one_byte_per_clock(profile.cir_mant, profile.cir_exp);
    model.commit(0, 0, 0, profile, 1);
    expect_packet(0, 10, 1500, 0, JT_YELLOW, "srTCM over CBS");
    expect_packet(0, 20, 600, 0, JT_GREEN, "srTCM refilled C");
    expect_packet(0, 30, 600, 0, JT_RED, "srTCM both short");
    expect_packet(0, 31, 0, 2, JT_GREEN, "srTCM zero length");
    expect_buckets(0, 31, 411, 510, "srTCM state");

    // RFC 4115 COUPLING
    profile = make_profile(JT_MODE_RFC4115, 1, 0, 1000, 2000);
    one_byte_per_clock(profile.cir_mant, profile.cir_exp);
    model.commit(1, 0, 0, profile, 0);
    expect_buckets(1, 1500, 1000, 500, "coupled overflow");
    profile.couple = 0;
    model.commit(2, 0, 0, profile, 0);
    expect_buckets(2, 1500, 1000, 0, "uncoupled overflow");

    // TRTCM COLOR-AWARE
    profile = make_profile(JT_MODE_TRTCM, 0, 1, 1000, 2000);
    model.commit(3, 0, 0, profile, 1);
    expect_packet(3, 1, 500, 1, JT_YELLOW, "trTCM yellow pre-color");
    expect_packet(3, 2, 1200, 0, JT_YELLOW, "trTCM C short");
    expect_packet(3, 3, 100, 2, JT_RED, "trTCM red pre-color");
    expect_packet(3, 4, 100, 3, JT_RED, "trTCM pre-color 3");
    expect_packet(3, 5, 100, 0, JT_GREEN, "trTCM green");
    expect_buckets(3, 6, 900, 200, "trTCM state");

    // SATURATED CREDIT
    if (jt_model::credit(64'h100_0000_0000, 262143, 31) != JT_CREDIT_MAX) begin
      errors++;
      $error("credit is not saturated at 2^61 - 1");
    end

    // LENGTH ADJUST AND PASS ACTION
    profile = make_profile(JT_MODE_SRTCM, 0, 0, 0, 0);
    profile.length_adjust = -32;
    profile.action[JT_GREEN] = JT_ACTION_PASS;
    model.commit(4, 0, 0, profile, 1);
    begin
      int meter_color;
      int color;
      bit drop;
      bit [31:0] packets[3];
      bit [39:0] bytes[3];
      model.packet(4, 1, 1, 10, 3, meter_color, color, drop);
      if (meter_color != JT_GREEN || color != JT_RED || drop) begin
        errors++;
        $error("adjusted length zero: meter color %0d color %0d drop %0d", meter_color, color,
               drop);
      end
      model.count_read(4, 1, packets, bytes);
      if (packets[JT_GREEN] != 1 || bytes[JT_GREEN] != 0) begin
        errors++;
        $error("counters after a zero-length packet: %0d packets %0d bytes", packets[JT_GREEN],
               bytes[JT_GREEN]);
      end
    end

    return errors;
  endfunction

endclass
