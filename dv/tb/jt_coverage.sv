// Functional coverage of metered packets.

class jt_coverage;
  int mode;
  int precolor;
  int meter_color;
  int action;
  int distance;

  // Own tallies, because some simulators report no covergroup figures.
  int unsigned precolor_hits[3][4][3];
  int unsigned distance_hits[3][10];

  covergroup packet_cg;
    mode_cp: coverpoint mode {bins srtcm = {0}; bins trtcm = {1}; bins rfc4115 = {2};}
    precolor_cp: coverpoint precolor {bins value[] = {[0 : 3]};}
    color_cp: coverpoint meter_color {bins green = {0}; bins yellow = {1}; bins red = {2};}
    action_cp: coverpoint action {bins pass = {0}; bins remark = {1}; bins drop = {2};}
    distance_cp: coverpoint distance {bins value[] = {[0 : 9]};}
    mode_precolor_color: cross mode_cp, precolor_cp, color_cp;
    mode_distance: cross mode_cp, distance_cp;
  endgroup

  function new();
    packet_cg = new();
  endfunction

  function void sample_packet(int mode, int precolor, int meter_color, int action, int distance);
    this.mode = mode;
    this.precolor = precolor;
    this.meter_color = meter_color;
    this.action = action;
    this.distance = distance;
    packet_cg.sample();
    precolor_hits[mode][precolor][meter_color]++;
    distance_hits[mode][distance]++;
  endfunction

  function int unsigned missing_crosses();
    int unsigned missing = 0;
    foreach (precolor_hits[m, p, c]) if (precolor_hits[m][p][c] == 0) missing++;
    foreach (distance_hits[m, d]) if (distance_hits[m][d] == 0) missing++;
    return missing;
  endfunction

  function void report();
    $display(
        "coverage: %0d of %0d mode, pre-color and color crosses and mode and distance crosses hit",
        36 + 30 - missing_crosses(), 36 + 30);
    if (!$test$plusargs("COVERAGE_DETAIL")) return;
    foreach (precolor_hits[m, p, c])
    if (precolor_hits[m][p][c] == 0)
      $display("coverage: not hit mode %0d pre-color %0d color %0d", m, p, c);
    foreach (distance_hits[m, d])
    if (distance_hits[m][d] == 0) $display("coverage: not hit mode %0d distance %0d", m, d);
  endfunction
endclass
