// Functional coverage of the ACL lookup: walks, matches, winners, commands and their meetings.

class jt_acl_coverage;
  localparam int DISTANCES = 9;  // slots between a command and a lookup, 0 to 8
  // A command's flight lasts 4 x LEVELS + 15 unheld cycles, at most 31 with four levels.
  localparam int FLIGHT_BINS = 8;  // offsets of a hold in a flight, four cycles a bin

  int level_kind;  // level * 4 + kind
  int leaf_depth;
  int gather_count;
  int row_matches;
  int winner;
  int command_code;  // read * 8 + table
  int meeting;  // lookup after the command: distance, before it: DISTANCES + distance
  int meeting_table;
  int hold_offset;  // unheld cycles from the command's slot to a hold, in bins of four
  bit hold_in_flight;

  // Own tallies, because some simulators report no covergroup figures.
  int unsigned level_kind_hits[5][4];
  int unsigned leaf_depth_hits[5];
  int unsigned gather_hits[10];
  int unsigned row_match_hits[9];
  int unsigned winner_hits[5];
  int unsigned command_hits[2][8];
  int unsigned meeting_hits[2][DISTANCES];
  int unsigned meeting_table_hits[8];
  int unsigned hold_hits[2];
  int unsigned hold_offset_hits[FLIGHT_BINS];

  covergroup walk_cg;
    level_kind_cp: coverpoint level_kind {bins kind[] = {[0 : 19]};}
    leaf_depth_cp: coverpoint leaf_depth {bins depth[] = {[0 : 4]};}
  endgroup

  covergroup gather_cg;
    count_cp: coverpoint gather_count {
      bins count[] = {[0 : 8]};
      bins above = {[9 : 15]};
    }
  endgroup

  covergroup match_cg;
    row_cp: coverpoint row_matches {bins ways[] = {[0 : 8]};}
    winner_cp: coverpoint winner {
      bins tree = {WINNER_TREE};
      bins spill = {WINNER_SPILL};
      bins list_default = {WINNER_DEFAULT};
      bins global_default = {WINNER_GLOBAL};
      bins out_of_range = {WINNER_RANGE};
    }
  endgroup

  covergroup command_cg;
    command_cp: coverpoint command_code {bins code[] = {[0 : 15]};}
  endgroup

  covergroup meeting_cg;
    distance_cp: coverpoint meeting {
      bins lookup_after[] = {[0 : DISTANCES - 1]};
      bins lookup_before[] = {[DISTANCES : 2 * DISTANCES - 1]};
    }
    table_cp: coverpoint meeting_table {bins target[] = {[0 : 7]};}
  endgroup

  covergroup hold_cg;
    in_flight_cp: coverpoint hold_in_flight;
    offset_cp: coverpoint hold_offset iff (hold_in_flight) {bins offset[] = {[0 : FLIGHT_BINS - 1]};}
  endgroup

  function new();
    walk_cg = new();
    gather_cg = new();
    match_cg = new();
    command_cg = new();
    meeting_cg = new();
    hold_cg = new();
  endfunction

  function void sample_lookup(tb_expected_t expected);
    if (!expected.decision_known) return;
    foreach (expected.kinds[depth]) begin
      if (expected.kinds[depth] < 0) continue;
      level_kind = depth * 4 + expected.kinds[depth];
      walk_cg.sample();
      level_kind_hits[depth][expected.kinds[depth]]++;
      if (expected.counts[depth] >= 0) begin
        gather_count = expected.counts[depth];
        gather_cg.sample();
        gather_hits[(gather_count > 8) ? 9 : gather_count]++;
      end
    end
    if (expected.leaf_depth >= 0) begin
      leaf_depth = expected.leaf_depth;
      walk_cg.sample();
      leaf_depth_hits[leaf_depth]++;
    end
    winner = expected.winner;
    row_matches = (expected.row_matches < 0) ? 0 : expected.row_matches;
    match_cg.sample();
    winner_hits[winner]++;
    if (expected.row_matches >= 0) row_match_hits[expected.row_matches]++;
  endfunction

  function void sample_command(bit read, int unsigned target);
    command_code = read * 8 + int'(target);
    command_cg.sample();
    command_hits[read][target]++;
  endfunction

  // A lookup read an entry that a command wrote or read, the given slots apart.
  function void sample_meeting(bit lookup_after, int distance, int target);
    meeting = lookup_after ? distance : DISTANCES + distance;
    meeting_table = target;
    meeting_cg.sample();
    meeting_hits[lookup_after][distance]++;
    meeting_table_hits[target]++;
  endfunction

  function void sample_hold(bit in_flight, int offset);
    hold_in_flight = in_flight;
    hold_offset = (offset / 4 >= FLIGHT_BINS) ? FLIGHT_BINS - 1 : offset / 4;
    hold_cg.sample();
    hold_hits[in_flight]++;
    if (in_flight) hold_offset_hits[hold_offset]++;
  endfunction

  function void report(tb_build_t build);
    int unsigned kinds_seen = 0;
    int unsigned kinds_total = 0;
    int unsigned depths_seen = 0;
    int unsigned gather_seen = 0;
    int unsigned rows_seen = 0;
    int unsigned winners_seen = 0;
    int unsigned commands_seen = 0;
    int unsigned commands_total = 0;
    int unsigned meetings_seen = 0;
    int unsigned offsets_seen = 0;
    int unsigned offsets_total = (4 * build.levels + 15 + 3) / 4;
    foreach (level_kind_hits[depth, kind])
    if (depth <= build.levels) begin
      kinds_total++;
      if (level_kind_hits[depth][kind] != 0) kinds_seen++;
    end
    foreach (leaf_depth_hits[depth]) if (leaf_depth_hits[depth] != 0) depths_seen++;
    foreach (gather_hits[count]) if (gather_hits[count] != 0) gather_seen++;
    foreach (row_match_hits[count]) if (row_match_hits[count] != 0) rows_seen++;
    foreach (winner_hits[kind]) if (winner_hits[kind] != 0) winners_seen++;
    foreach (command_hits[read, target])
    if (target < 1 + build.levels || target >= TABLE_BUCKET) begin
      commands_total++;
      if (command_hits[read][target] != 0) commands_seen++;
    end
    foreach (meeting_hits[after, distance]) if (meeting_hits[after][distance] != 0) meetings_seen++;
    for (int offset = 0; offset < offsets_total; offset++)
    if (hold_offset_hits[offset] != 0) offsets_seen++;
    $display("coverage: level x kind %0d of %0d, leaf depth %0d of %0d, gather count %0d of 10",
             kinds_seen, kinds_total, depths_seen, build.levels + 1, gather_seen);
    $display("coverage: row matches %0d of %0d, winner %0d of 5, command %0d of %0d",
             rows_seen, build.ways + 1, winners_seen, commands_seen, commands_total);
    $display("coverage: command and lookup meetings %0d of %0d, holds in flight %0d of %0d",
             meetings_seen, 2 * DISTANCES, offsets_seen, offsets_total);
    if (!$test$plusargs("COVERAGE_DETAIL")) return;
    foreach (level_kind_hits[depth, kind])
    if (depth <= build.levels && level_kind_hits[depth][kind] == 0)
      $display("coverage: not hit kind %0d at level %0d", kind, depth);
    foreach (gather_hits[count])
    if (gather_hits[count] == 0) $display("coverage: not hit gather count bin %0d", count);
    foreach (row_match_hits[count])
    if (count <= build.ways && row_match_hits[count] == 0)
      $display("coverage: not hit %0d matches in a row", count);
    foreach (winner_hits[kind])
    if (winner_hits[kind] == 0) $display("coverage: not hit winner %0d", kind);
    foreach (meeting_hits[after, distance])
    if (meeting_hits[after][distance] == 0)
      $display("coverage: not hit lookup %s a command at distance %0d", after ? "after" : "before",
               distance);
  endfunction
endclass
