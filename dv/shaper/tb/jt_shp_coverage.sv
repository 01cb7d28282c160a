// Functional coverage of the shaper: what held a queue back, waits, commits and pauses.

class jt_shp_coverage;
  // LEVEL THAT HELD A QUEUE BACK
  localparam int HELD_NONE = 0;
  localparam int HELD_QUEUE = 1;
  localparam int HELD_NODE = 2;
  localparam int HELD_PORT = 3;
  localparam int HELD_PAUSE = 4;
  localparam int HELD_DISABLED = 5;
  localparam int HELD_SERVICE = 6;

  // COMMIT TARGET STATE
  localparam int STATE_IDLE = 0;
  localparam int STATE_HEAD = 1;
  localparam int STATE_SERVICE = 2;
  localparam int STATE_DEBT = 3;

  // COMMAND CODES
  localparam int CODE_QUEUE = JT_SHP_TARGET_QUEUE * 16;
  localparam int CODE_NODE = JT_SHP_TARGET_NODE * 16;
  localparam int CODE_PORT = JT_SHP_TARGET_PORT * 16;
  localparam int CODE_COMMIT = JT_SHP_OP_COMMIT * 4;
  localparam int CODE_REFILL = JT_SHP_OP_COMMIT_REFILL * 4;
  localparam int CODE_READ = JT_SHP_OP_READ * 4;

  int held;
  int wait_bin;
  int held_wait;
  int command;
  int pause_bin;
  bit pause_last_dequeue;
  bit pause_host;

  // Own tallies, because some simulators report no covergroup figures.
  int unsigned held_hits[7][6];
  int unsigned commit_hits[3][3][4];
  int unsigned pause_hits[4][2];

  // Level and wait as one value. A head that waited two cycles was selected in the first cycle it
  // could be, so only the level none is counted with that wait. A level recorded for such a head
  // comes from the scoreboard's conservative bookkeeping, not from a real hold.
  covergroup held_cg;
    held_cp: coverpoint held {bins level[] = {[HELD_NONE : HELD_SERVICE]};}
    wait_cp: coverpoint wait_bin {bins length[] = {[0 : 5]};}
    held_wait_cp: coverpoint held_wait {
      bins none[] = {[HELD_NONE * 8 : HELD_NONE * 8 + 5]};
      bins queue[] = {[HELD_QUEUE * 8 + 1 : HELD_QUEUE * 8 + 5]};
      bins node[] = {[HELD_NODE * 8 + 1 : HELD_NODE * 8 + 5]};
      bins port[] = {[HELD_PORT * 8 + 1 : HELD_PORT * 8 + 5]};
      bins pause[] = {[HELD_PAUSE * 8 + 1 : HELD_PAUSE * 8 + 5]};
      bins disabled[] = {[HELD_DISABLED * 8 + 1 : HELD_DISABLED * 8 + 5]};
      bins service[] = {[HELD_SERVICE * 8 + 1 : HELD_SERVICE * 8 + 5]};
    }
  endgroup

  // Target, opcode and state as one value, with bins for the 33 combinations that can occur. The
  // port has no head state, and Verilator ignores ignore_bins on a cross, so a cross would keep
  // the three port head bins.
  covergroup commit_cg;
    command_cp: coverpoint command {
      bins queue_commit_idle = {CODE_QUEUE + CODE_COMMIT + STATE_IDLE};
      bins queue_commit_head = {CODE_QUEUE + CODE_COMMIT + STATE_HEAD};
      bins queue_commit_service = {CODE_QUEUE + CODE_COMMIT + STATE_SERVICE};
      bins queue_commit_debt = {CODE_QUEUE + CODE_COMMIT + STATE_DEBT};
      bins queue_refill_idle = {CODE_QUEUE + CODE_REFILL + STATE_IDLE};
      bins queue_refill_head = {CODE_QUEUE + CODE_REFILL + STATE_HEAD};
      bins queue_refill_service = {CODE_QUEUE + CODE_REFILL + STATE_SERVICE};
      bins queue_refill_debt = {CODE_QUEUE + CODE_REFILL + STATE_DEBT};
      bins queue_read_idle = {CODE_QUEUE + CODE_READ + STATE_IDLE};
      bins queue_read_head = {CODE_QUEUE + CODE_READ + STATE_HEAD};
      bins queue_read_service = {CODE_QUEUE + CODE_READ + STATE_SERVICE};
      bins queue_read_debt = {CODE_QUEUE + CODE_READ + STATE_DEBT};
      bins node_commit_idle = {CODE_NODE + CODE_COMMIT + STATE_IDLE};
      bins node_commit_head = {CODE_NODE + CODE_COMMIT + STATE_HEAD};
      bins node_commit_service = {CODE_NODE + CODE_COMMIT + STATE_SERVICE};
      bins node_commit_debt = {CODE_NODE + CODE_COMMIT + STATE_DEBT};
      bins node_refill_idle = {CODE_NODE + CODE_REFILL + STATE_IDLE};
      bins node_refill_head = {CODE_NODE + CODE_REFILL + STATE_HEAD};
      bins node_refill_service = {CODE_NODE + CODE_REFILL + STATE_SERVICE};
      bins node_refill_debt = {CODE_NODE + CODE_REFILL + STATE_DEBT};
      bins node_read_idle = {CODE_NODE + CODE_READ + STATE_IDLE};
      bins node_read_head = {CODE_NODE + CODE_READ + STATE_HEAD};
      bins node_read_service = {CODE_NODE + CODE_READ + STATE_SERVICE};
      bins node_read_debt = {CODE_NODE + CODE_READ + STATE_DEBT};
      bins port_commit_idle = {CODE_PORT + CODE_COMMIT + STATE_IDLE};
      bins port_commit_service = {CODE_PORT + CODE_COMMIT + STATE_SERVICE};
      bins port_commit_debt = {CODE_PORT + CODE_COMMIT + STATE_DEBT};
      bins port_refill_idle = {CODE_PORT + CODE_REFILL + STATE_IDLE};
      bins port_refill_service = {CODE_PORT + CODE_REFILL + STATE_SERVICE};
      bins port_refill_debt = {CODE_PORT + CODE_REFILL + STATE_DEBT};
      bins port_read_idle = {CODE_PORT + CODE_READ + STATE_IDLE};
      bins port_read_service = {CODE_PORT + CODE_READ + STATE_SERVICE};
      bins port_read_debt = {CODE_PORT + CODE_READ + STATE_DEBT};
    }
  endgroup

  covergroup pause_cg;
    length_cp: coverpoint pause_bin {bins length[] = {[0 : 3]};}
    last_cp: coverpoint pause_last_dequeue;
    host_cp: coverpoint pause_host;
    length_last: cross length_cp, last_cp;
  endgroup

  function new();
    held_cg = new();
    commit_cg = new();
    pause_cg = new();
  endfunction

  static function int bin_of_wait(longint unsigned cycles);
    if (cycles <= 2) return 0;
    if (cycles <= 8) return 1;
    if (cycles <= 32) return 2;
    if (cycles <= 256) return 3;
    if (cycles <= 2048) return 4;
    return 5;
  endfunction

  // A dequeue, with what last held its queue back and how long its head waited.
  function void sample_dequeue(int held, longint unsigned wait_cycles);
    this.held = held;
    wait_bin = bin_of_wait(wait_cycles);
    held_wait = held * 8 + wait_bin;
    held_cg.sample();
    held_hits[held][wait_bin]++;
  endfunction

  function void sample_command(int target, int opcode, int state);
    command = target * 16 + opcode * 4 + state;
    commit_cg.sample();
    commit_hits[target][opcode-1][state]++;
  endfunction

  function void sample_pause(longint unsigned length, bit last_dequeue, bit host);
    pause_bin = (length <= 1) ? 0 : (length <= 7) ? 1 : (length <= 63) ? 2 : 3;
    pause_last_dequeue = last_dequeue;
    pause_host = host;
    pause_cg.sample();
    pause_hits[pause_bin][last_dequeue]++;
  endfunction

  static function bit reachable(int target, int state);
    return target != JT_SHP_TARGET_PORT || state != STATE_HEAD;
  endfunction

  static function bit counted(int held, int wait_bin);
    return held == HELD_NONE || wait_bin != 0;
  endfunction

  function void report();
    int unsigned held_seen = 0;
    int unsigned commit_seen = 0;
    int unsigned pause_seen = 0;
    foreach (held_hits[h, w]) if (held_hits[h][w] != 0 && counted(h, w)) held_seen++;
    foreach (commit_hits[t, o, s])
    if (commit_hits[t][o][s] != 0 && reachable(t, s)) commit_seen++;
    foreach (pause_hits[l, d]) if (pause_hits[l][d] != 0) pause_seen++;
    $display("coverage: held x wait %0d of 36, command x state %0d of 33, pause x last %0d of 8",
             held_seen, commit_seen, pause_seen);
    if (!$test$plusargs("COVERAGE_DETAIL")) return;
    foreach (held_hits[h, w])
    if (held_hits[h][w] == 0 && counted(h, w)) $display("coverage: not hit held %0d wait bin %0d", h, w);
    foreach (commit_hits[t, o, s])
    if (commit_hits[t][o][s] == 0 && reachable(t, s))
      $display("coverage: not hit target %0d opcode %0d state %0d", t, o + 1, s);
    foreach (pause_hits[l, d])
    if (pause_hits[l][d] == 0) $display("coverage: not hit pause bin %0d last %0d", l, d);
  endfunction
endclass
