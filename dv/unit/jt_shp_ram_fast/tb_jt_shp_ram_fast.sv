// One-cycle RAM wrapper unit test: flop and packed macro forms against an array model.
module jt_shp_ram_fast_bench #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16
) (
    input  logic clk,
    input  int   random_cycles,
    output logic finished,
    output int   errors,
    output int   checks
);

  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam bit MACROS = DEPTH * WIDTH > 4096;
  localparam int PER_ROW = WIDTH <= 8 ? 8 : WIDTH <= 16 ? 4 : WIDTH <= 32 ? 2 : 1;
  localparam int BANK_ENTRIES = MACROS ? 64 * PER_ROW : DEPTH;
  localparam int BANKS = (DEPTH + BANK_ENTRIES - 1) / BANK_ENTRIES;
  localparam int REPORTED_ERRORS = 10;
  localparam int HISTORY = 12;

  typedef logic [ADDRESS_W-1:0] address_t;
  typedef logic [WIDTH-1:0] word_t;

  typedef struct {
    logic     read;
    address_t read_address;
    logic     write;
    address_t write_address;
    word_t    data;
    word_t    mask;
    int       case_number;
  } op_t;

  typedef enum int {
    WRITE_NONE,
    WRITE_SAME,
    WRITE_SAME_PARTIAL,
    WRITE_NEIGHBOR,
    WRITE_SAME_BANK,
    WRITE_OTHER_BANK,
    WRITE_MIXED
  } write_pattern_e;

  // DUT
  logic     rst_n;
  logic     read_enable;
  address_t read_address;
  word_t    read_data;
  logic     write_enable;
  address_t write_address;
  word_t    write_data;
  word_t    write_mask;

  jt_shp_ram_fast #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask)
  );

  // MODEL
  // Only bits written since the start are compared.
  word_t    memory         [DEPTH];
  word_t    known          [DEPTH];
  word_t    expected;
  word_t    expected_known;
  word_t    shown;
  bit       shown_valid;
  address_t last_read;
  int       last_case;
  longint   last_cycle;
  longint   cycle;
  int       read_checks;
  int       kept_checks;
  string    case_text      [int];
  string    history        [    $];
  address_t hot            [    $];

  // STIMULUS HELPERS
  function automatic bit coin();
    return $urandom_range(1) == 1;
  endfunction

  function automatic word_t random_word();
    word_t word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | word_t'($urandom());
    end
    return word;
  endfunction

  function automatic word_t random_mask();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return word_t'(1) << $urandom_range(WIDTH - 1);
      2: return random_word();
      default: return '1;
    endcase
  endfunction

  function automatic address_t any_address();
    return address_t'($urandom_range(DEPTH - 1));
  endfunction

  function automatic address_t pick_address();
    if (coin()) return hot[$urandom_range(hot.size()-1)];
    return any_address();
  endfunction

  function automatic address_t same_bank_address(address_t near);
    int base = (int'(near) / BANK_ENTRIES) * BANK_ENTRIES;
    int last = (base + BANK_ENTRIES < DEPTH ? base + BANK_ENTRIES : DEPTH) - 1;
    address_t other = near;
    if (last == base) return near;
    while (other == near) other = address_t'($urandom_range(last, base));
    return other;
  endfunction

  function automatic address_t other_bank_address(address_t near);
    address_t other;
    if (BANKS == 1) return same_bank_address(near);
    do other = any_address(); while (int'(other) / BANK_ENTRIES == int'(near) / BANK_ENTRIES);
    return other;
  endfunction

  // Another entry of the same macro row where rows hold several entries.
  function automatic address_t neighbor_address(address_t near);
    int other;
    if (PER_ROW == 1) return same_bank_address(near);
    other = int'(near) ^ (1 << $urandom_range($clog2(PER_ROW) - 1));
    if (other >= DEPTH) return same_bank_address(near);
    return address_t'(other);
  endfunction

  function automatic op_t idle_op(int case_number);
    op_t op;
    op.read = 1'b0;
    op.read_address = any_address();
    op.write = 1'b0;
    op.write_address = any_address();
    op.data = random_word();
    op.mask = random_word();
    op.case_number = case_number;
    return op;
  endfunction

  function automatic op_t read_op(address_t address, int case_number);
    op_t op = idle_op(case_number);
    op.read = 1'b1;
    op.read_address = address;
    return op;
  endfunction

  function automatic op_t write_op(address_t address, word_t mask, int case_number);
    op_t op = idle_op(case_number);
    op.write = 1'b1;
    op.write_address = address;
    op.mask = mask;
    return op;
  endfunction

  // Adds the pattern's write to an op, most of the time.
  function automatic op_t with_write(op_t op, write_pattern_e pattern, address_t near);
    write_pattern_e chosen = pattern;
    if (chosen == WRITE_MIXED) begin
      if ($urandom_range(3) == 0) return op;
      chosen = write_pattern_e'($urandom_range(WRITE_OTHER_BANK, WRITE_SAME));
    end
    op.write = chosen != WRITE_NONE;
    op.mask  = random_mask();
    case (chosen)
      WRITE_SAME: begin
        op.write_address = near;
        op.mask = '1;
      end
      WRITE_SAME_PARTIAL: op.write_address = near;
      WRITE_NEIGHBOR: op.write_address = neighbor_address(near);
      WRITE_SAME_BANK: op.write_address = same_bank_address(near);
      default: op.write_address = other_bank_address(near);
    endcase
    return op;
  endfunction

  function automatic string describe(op_t op);
    string text;
    text = $sformatf("c%0d", cycle + 1);
    if (op.read) text = {text, $sformatf(" read %0d", op.read_address)};
    if (op.write)
      text = {text, $sformatf(" write %0d=%h mask %h", op.write_address, op.data, op.mask)};
    if (!op.read && !op.write) text = {text, " idle"};
    return text;
  endfunction

  // CHECKS
  task automatic fail(string message, int case_number);
    errors++;
    if (errors <= REPORTED_ERRORS) begin
      $error("%0dx%0d %s (case %s)", DEPTH, WIDTH, message, case_text.exists(case_number
             ) ? case_text[case_number] : "none");
      if (errors <= 3) foreach (history[i]) $display("  %s", history[i]);
    end
  endtask

  task automatic step(op_t op);
    read_enable = op.read;
    read_address = op.read_address;
    write_enable = op.write;
    write_address = op.write_address;
    write_data = op.data;
    write_mask = op.mask;
    history.push_back(describe(op));
    if (history.size() > HISTORY) void'(history.pop_front());

    // read before write: a write at the read edge is not seen
    @(posedge clk);
    cycle++;
    if (op.read) begin
      expected = memory[op.read_address];
      expected_known = known[op.read_address];
      last_read = op.read_address;
      last_case = op.case_number;
      last_cycle = cycle;
    end
    if (op.write) begin
      memory[op.write_address] = (memory[op.write_address] & ~op.mask) | (op.data & op.mask);
      known[op.write_address] |= op.mask;
    end

    @(negedge clk);
    if (op.read) begin
      read_checks++;
      if ((read_data & expected_known) !== (expected & expected_known)) begin
        fail($sformatf(
             "read of %0d at c%0d: expected %h (known bits %h) seen %h",
             last_read,
             cycle,
             expected,
             expected_known,
             read_data
             ), op.case_number);
      end
      shown = read_data;
      shown_valid = 1'b1;
    end else if (shown_valid) begin
      kept_checks++;
      if (read_data !== shown) begin
        fail($sformatf(
             "read_data of %0d, read at c%0d, changed at c%0d without a read: was %h now %h",
             last_read,
             last_cycle,
             cycle,
             shown,
             read_data
             ), last_case);
      end
    end
  endtask

  // The array keeps its contents across a reset.
  task automatic reset(int cycles);
    rst_n = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    history.push_back($sformatf("c%0d reset for %0d cycles", cycle, cycles));
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    shown_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // PHASES
  task automatic fill_and_read_back();
    int case_number = 1;
    case_text[case_number] = "fill every address, then read it back to back";
    for (int entry = 0; entry < DEPTH; entry++) step(write_op(address_t'(entry), '1, case_number));
    for (int entry = 0; entry < DEPTH; entry++) step(read_op(address_t'(entry), case_number));
    case_number = 2;
    case_text[case_number] = "read from the top, writing the next entry read or the one just read";
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      op_t op = read_op(address_t'(entry), case_number);
      if (entry > 0 && coin()) begin
        op.write = 1'b1;
        op.write_address = address_t'(entry - 1);
        op.mask = random_mask();
      end else if (coin()) begin
        op = with_write(op, WRITE_SAME_PARTIAL, address_t'(entry));
      end
      step(op);
      if ($urandom_range(3) == 0) step(idle_op(case_number));
    end
  endtask

  // Every distance from a read to the next, with writes in every cycle between.
  task automatic distance_sweep();
    int case_number = 100;
    for (int pattern = WRITE_NONE; pattern <= WRITE_MIXED; pattern++) begin
      for (int distance = 0; distance <= 6; distance++) begin
        repeat (4) begin
          address_t address = pick_address();
          write_pattern_e writes = write_pattern_e'(pattern);
          case_number++;
          case_text[case_number] =
              $sformatf("distance sweep, %0d cycles to the next read, %s", distance, writes.name());
          step(with_write(read_op(address, case_number), writes, address));
          repeat (distance) step(with_write(idle_op(case_number), writes, address));
          if (coin()) step(with_write(read_op(address, case_number), writes, address));
          else step(with_write(read_op(neighbor_address(address), case_number), writes, address));
        end
      end
    end
  endtask

  // Random traffic in spells of one read rate, write rate and address spread.
  task automatic random_mix(int cycles, int case_first);
    int case_number = case_first;
    int read_percent = 50;
    int write_percent = 30;
    bit hot_only = 1'b0;
    for (int count = 0; count < cycles; count++) begin
      op_t op;
      if (count % 400 == 0) begin
        read_percent = $urandom_range(100);
        write_percent = $urandom_range(100);
        hot_only = coin();
        case_number++;
        case_text[case_number] = $sformatf(
            "random, read %0d%%, write %0d%%, %s addresses",
            read_percent,
            write_percent,
            hot_only ? "hot" : "all"
        );
      end
      op = idle_op(case_number);
      op.read_address = hot_only ? hot[$urandom_range(hot.size()-1)] : pick_address();
      case ($urandom_range(
          3
      ))
        0: op.write_address = op.read_address;
        1: op.write_address = neighbor_address(op.read_address);
        default: op.write_address = hot_only ? hot[$urandom_range(hot.size()-1)] : pick_address();
      endcase
      op.mask  = random_mask();
      op.read  = $urandom_range(99) < read_percent;
      op.write = $urandom_range(99) < write_percent;
      step(op);
    end
  endtask

  // A reset between reads, then accesses from the first cycle after it.
  task automatic reset_in_traffic();
    int case_number = 600;
    case_text[case_number] = "reset between reads, then a read in the first cycle after it";
    for (int round = 0; round < 8; round++) begin
      address_t address = pick_address();
      repeat ($urandom_range(
          3
      ))
      step(with_write(read_op(pick_address(), case_number), WRITE_MIXED, address));
      reset(1 + $urandom_range(3));
      if (round < 4) step(read_op(address, case_number));
      else step(with_write(read_op(address, case_number), WRITE_SAME_PARTIAL, address));
      repeat (round % 3) step(with_write(idle_op(case_number), WRITE_SAME_PARTIAL, address));
      step(read_op(address, case_number));
      repeat (2) step(idle_op(case_number));
    end
  endtask

  initial begin
    finished = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    read_checks = 0;
    kept_checks = 0;
    foreach (known[entry]) known[entry] = '0;
    shown_valid = 1'b0;
    hot = {address_t'(0), address_t'(DEPTH - 1)};
    for (int bank = 0; bank < BANKS; bank++) begin
      int last;
      last = (bank + 1) * BANK_ENTRIES < DEPTH ? (bank + 1) * BANK_ENTRIES - 1 : DEPTH - 1;
      hot.push_back(address_t'(bank * BANK_ENTRIES));
      hot.push_back(address_t'(last));
    end
    repeat (4) hot.push_back(any_address());

    read_enable = 1'b0;
    read_address = '0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    write_mask = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fill_and_read_back();
    distance_sweep();
    random_mix(random_cycles / 2, 1000);
    reset_in_traffic();
    random_mix(random_cycles - random_cycles / 2, 2000);
    repeat (4) step(idle_op(0));

    checks = read_checks;
    $display(
        "%0dx%0d %s: %0d reads and %0d cycles without a read checked over %0d cycles, %0d errors",
        DEPTH, WIDTH, MACROS ? "macros" : "flops", read_checks, kept_checks, cycle, errors);
    finished = 1'b1;
  end

endmodule

module tb_jt_shp_ram_fast;

  localparam int BENCHES = 8;

  logic clk = 1'b0;
  always #1 clk = !clk;

  int random_cycles;
  logic [BENCHES-1:0] finished;
  int errors[BENCHES];
  int checks[BENCHES];

  initial if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 20000;

  // FLOPS
  jt_shp_ram_fast_bench #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flops (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[0]),
      .errors       (errors[0]),
      .checks       (checks[0])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(256),
      .WIDTH(16)
  ) u_flops_full (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[1]),
      .errors       (errors[1]),
      .checks       (checks[1])
  );

  // MACRO ROWS
  jt_shp_ram_fast_bench #(
      .DEPTH(1024),
      .WIDTH(7)
  ) u_eight_a_row (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[2]),
      .errors       (errors[2]),
      .checks       (checks[2])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(512),
      .WIDTH(13)
  ) u_four_a_row (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[3]),
      .errors       (errors[3]),
      .checks       (checks[3])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(2048),
      .WIDTH(11)
  ) u_eight_macros (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[4]),
      .errors       (errors[4]),
      .checks       (checks[4])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(256),
      .WIDTH(24)
  ) u_two_a_row (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[5]),
      .errors       (errors[5]),
      .checks       (checks[5])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_one_a_row (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[6]),
      .errors       (errors[6]),
      .checks       (checks[6])
  );

  jt_shp_ram_fast_bench #(
      .DEPTH(200),
      .WIDTH(40)
  ) u_partial_bank (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[7]),
      .errors       (errors[7]),
      .checks       (checks[7])
  );

  // Cycle watchdog
  initial begin
    repeat (4 * random_cycles + 100000) @(posedge clk);
    $fatal(1, "cycle watchdog: the benches did not finish");
  end

  initial begin
    string name;
    int total_errors;
    int total_checks;
    total_errors = 0;
    total_checks = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "jt_shp_ram_fast";
    wait (finished == '1);
    for (int bench = 0; bench < BENCHES; bench++) begin
      total_errors += errors[bench];
      total_checks += checks[bench];
      if (checks[bench] < 1000) begin
        total_errors++;
        $error("bench %0d checked only %0d reads", bench, checks[bench]);
      end
    end
    $display("%s: %0d reads checked, %0d errors", name, total_checks, total_errors);
    if (total_errors == 0) $display("%s: PASSED", name);
    else $error("%s: FAILED", name);
    $finish;
  end

endmodule
