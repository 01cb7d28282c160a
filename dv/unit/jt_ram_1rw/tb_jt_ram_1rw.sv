// Single-port RAM wrapper unit test: flop and macro forms against an array model.
module jt_ram_1rw_bench #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 39
) (
    input  logic clk,
    input  int   random_cycles,
    output logic finished,
    output int   errors,
    output int   checks
);

  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam bit MACROS = DEPTH * WIDTH > 4096;
  localparam int BANK_ROWS = MACROS ? 2048 : DEPTH;
  localparam int BANKS = (DEPTH + BANK_ROWS - 1) / BANK_ROWS;
  localparam int REPORTED_ERRORS = 10;
  localparam int HISTORY = 16;

  typedef logic [ADDRESS_W-1:0] address_t;
  typedef logic [WIDTH-1:0] word_t;

  typedef struct {
    logic     hold;
    logic     read;
    logic     write;
    address_t address;
    word_t    data;
    int       case_number;
  } op_t;

  typedef struct {
    bit       valid;
    bit       known;
    address_t address;
    word_t    word;
    int       case_number;
    longint   cycle;
  } read_t;

  typedef enum int {
    WRITE_NONE,
    WRITE_SAME,
    WRITE_SAME_BANK,
    WRITE_OTHER_BANK,
    WRITE_MIXED
  } write_pattern_e;

  // DUT
  logic rst_n;
  logic hold;
  logic read_enable;
  logic write_enable;
  address_t address;
  word_t write_data;
  word_t read_data;

  jt_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (hold),
      .read_enable (read_enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // MODEL
  word_t    memory      [DEPTH];
  bit       known       [DEPTH];
  read_t    pipe        [    2];
  read_t    taken;
  word_t    shown;
  bit       shown_valid;
  longint   cycle;
  int       take_checks;
  int       held_checks;
  string    case_text   [int];
  string    history     [    $];
  address_t hot         [    $];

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

  function automatic address_t any_address();
    return address_t'($urandom_range(DEPTH - 1));
  endfunction

  function automatic address_t pick_address();
    if (coin()) return hot[$urandom_range(hot.size()-1)];
    return any_address();
  endfunction

  function automatic address_t same_bank_address(address_t near);
    int base = (int'(near) / BANK_ROWS) * BANK_ROWS;
    int last = (base + BANK_ROWS < DEPTH ? base + BANK_ROWS : DEPTH) - 1;
    address_t other = near;
    if (last == base) return near;
    while (other == near) other = address_t'($urandom_range(last, base));
    return other;
  endfunction

  function automatic address_t other_bank_address(address_t near);
    address_t other;
    if (BANKS == 1) return same_bank_address(near);
    do other = any_address(); while (int'(other) / BANK_ROWS == int'(near) / BANK_ROWS);
    return other;
  endfunction

  function automatic address_t pattern_address(write_pattern_e pattern, address_t read_address);
    write_pattern_e chosen = pattern;
    if (chosen == WRITE_MIXED)
      chosen = write_pattern_e'($urandom_range(WRITE_OTHER_BANK, WRITE_SAME));
    case (chosen)
      WRITE_SAME: return read_address;
      WRITE_SAME_BANK: return same_bank_address(read_address);
      default: return other_bank_address(read_address);
    endcase
  endfunction

  function automatic op_t idle_op(int case_number);
    op_t op;
    op.hold = 1'b0;
    op.read = 1'b0;
    op.write = 1'b0;
    op.address = any_address();
    op.data = random_word();
    op.case_number = case_number;
    return op;
  endfunction

  function automatic op_t read_op(address_t read_address, int case_number);
    op_t op = idle_op(case_number);
    op.read = 1'b1;
    op.address = read_address;
    return op;
  endfunction

  function automatic op_t write_op(address_t write_address, int case_number);
    op_t op = idle_op(case_number);
    op.write = 1'b1;
    op.read = coin();
    op.address = write_address;
    return op;
  endfunction

  // A cycle between a read and its take: held or not, with a write where the pattern has one.
  function automatic op_t between_op(bit held, write_pattern_e pattern, address_t read_address,
                                     int case_number);
    op_t op;
    bit  write = pattern != WRITE_NONE && !(pattern == WRITE_MIXED && $urandom_range(3) == 0);
    if (write) op = write_op(pattern_address(pattern, read_address), case_number);
    else op = idle_op(case_number);
    if (held) op.read = coin();
    op.hold = held;
    return op;
  endfunction

  function automatic string describe(op_t op);
    string text;
    text = $sformatf("c%0d%s", cycle + 1, op.hold ? " hold" : "");
    if (op.write) text = {text, $sformatf(" write %0d=%h", op.address, op.data)};
    if (op.read) text = {text, $sformatf(" read %0d", op.address)};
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
    bit unheld;
    hold = op.hold;
    read_enable = op.read;
    write_enable = op.write;
    address = op.address;
    write_data = op.data;
    history.push_back(describe(op));
    if (history.size() > HISTORY) void'(history.pop_front());

    @(posedge clk);
    cycle++;
    unheld = !op.hold;
    if (unheld) begin
      taken = pipe[1];
      pipe[1] = pipe[0];
      pipe[0].valid = op.read && !op.write;
      pipe[0].known = known[op.address];
      pipe[0].address = op.address;
      pipe[0].word = memory[op.address];
      pipe[0].case_number = op.case_number;
      pipe[0].cycle = cycle;
    end
    if (op.write) begin
      memory[op.address] = op.data;
      known[op.address]  = 1'b1;
    end

    @(negedge clk);
    if (unheld) begin
      if (taken.valid && taken.known) begin
        take_checks++;
        if (read_data !== taken.word) begin
          fail($sformatf(
               "read of %0d at c%0d taken at c%0d: expected %h seen %h",
               taken.address,
               taken.cycle,
               cycle,
               taken.word,
               read_data
               ), taken.case_number);
        end
      end
      shown = read_data;
      shown_valid = 1'b1;
    end else if (shown_valid) begin
      held_checks++;
      if (read_data !== shown) begin
        fail($sformatf(
             "read_data changed under hold at c%0d: was %h now %h", cycle, shown, read_data),
             taken.case_number);
      end
    end
  endtask

  // In-flight reads are dropped by a reset, and the array keeps its contents.
  task automatic reset(int cycles);
    rst_n = 1'b0;
    hold = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    history.push_back($sformatf("c%0d reset for %0d cycles", cycle, cycles));
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    pipe[0].valid = 1'b0;
    pipe[1].valid = 1'b0;
    taken.valid = 1'b0;
    shown_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // PHASES
  task automatic fill_and_read_back();
    int case_number = 1;
    case_text[case_number] = "fill every address, then read it back to back";
    for (int row = 0; row < DEPTH; row++) begin
      op_t op = write_op(address_t'(row), case_number);
      op.hold = $urandom_range(3) == 0;
      step(op);
    end
    for (int row = 0; row < DEPTH; row++) step(read_op(address_t'(row), case_number));
    case_number = 2;
    case_text[case_number] = "read every address from the top under random holds";
    for (int row = DEPTH - 1; row >= 0; row--) begin
      op_t op = read_op(address_t'(row), case_number);
      while ($urandom_range(
          2
      ) == 0)
      step(between_op(1'b1, WRITE_NONE, address_t'(row), case_number));
      step(op);
    end
  endtask

  // Every hold length in each gap between a read and its take, and after the take.
  task automatic hold_sweep();
    int case_number = 100;
    for (int pattern = WRITE_NONE; pattern <= WRITE_MIXED; pattern++) begin
      for (int first_gap = 0; first_gap <= 6; first_gap++) begin
        for (int second_gap = 0; second_gap <= 6; second_gap++) begin
          address_t read_address = pick_address();
          int after = (first_gap + 2 * second_gap + pattern) % 5;
          write_pattern_e writes = write_pattern_e'(pattern);
          op_t op;
          case_number++;
          case_text[case_number] = $sformatf(
              "hold sweep, %0d held before the second edge, %0d before the take, %0d after, %s",
              first_gap,
              second_gap,
              after,
              writes.name()
          );
          step(read_op(read_address, case_number));
          repeat (first_gap) step(between_op(1'b1, writes, read_address, case_number));

          // second edge: a write, or the next read back to back
          op = between_op(1'b0, writes, read_address, case_number);
          if (!op.write && coin()) op = read_op(pick_address(), case_number);
          step(op);
          repeat (second_gap) step(between_op(1'b1, writes, read_address, case_number));

          // take edge
          op = between_op(1'b0, writes, read_address, case_number);
          if (!op.write && coin()) op = read_op(pick_address(), case_number);
          step(op);
          repeat (after) step(between_op(1'b1, writes, read_address, case_number));
        end
      end
    end
  endtask

  // A read and a write in one cycle: the write takes the port and the read is lost.
  task automatic read_with_write();
    int case_number = 500;
    case_text[case_number] = "read and write in one cycle, then reads of both addresses";
    repeat (200) begin
      address_t first = pick_address();
      address_t second = coin() ? first : same_bank_address(first);
      op_t op = write_op(second, case_number);
      step(read_op(pick_address(), case_number));
      op.read = 1'b1;
      op.hold = $urandom_range(3) == 0;
      step(op);
      while (coin()) step(between_op(1'b1, WRITE_NONE, first, case_number));
      step(read_op(second, case_number));
      step(read_op(first, case_number));
      repeat ($urandom_range(2)) step(idle_op(case_number));
    end
  endtask

  // Random traffic in spells of one hold rate, read rate and address spread.
  task automatic random_mix(int cycles, int case_first);
    int case_number = case_first;
    int hold_percent = 0;
    int read_percent = 50;
    int write_percent = 30;
    bit hot_only = 1'b0;
    for (int count = 0; count < cycles; count++) begin
      op_t op;
      if (count % 400 == 0) begin
        int hold_choices[5] = '{0, 10, 30, 60, 90};
        hold_percent = hold_choices[$urandom_range(4)];
        read_percent = $urandom_range(100);
        write_percent = $urandom_range(60);
        hot_only = coin();
        case_number++;
        case_text[case_number] = $sformatf(
            "random, hold %0d%%, read %0d%%, write %0d%%, %s addresses",
            hold_percent,
            read_percent,
            write_percent,
            hot_only ? "hot" : "all"
        );
      end
      op = idle_op(case_number);
      op.address = hot_only ? hot[$urandom_range(hot.size()-1)] : pick_address();
      op.hold = $urandom_range(99) < hold_percent;
      op.read = $urandom_range(99) < read_percent;
      op.write = $urandom_range(99) < write_percent;
      step(op);
    end
  endtask

  // A reset with reads in flight, then accesses from the first cycle after it.
  task automatic reset_in_traffic();
    int case_number = 600;
    case_text[case_number] = "reset with reads in flight, then a read in the first cycle after it";
    for (int round = 0; round < 8; round++) begin
      address_t first = pick_address();
      repeat ($urandom_range(3)) step(read_op(pick_address(), case_number));
      if (round % 2 == 1) step(between_op(1'b1, WRITE_SAME, first, case_number));
      reset(1 + $urandom_range(3));
      if (round < 4) begin
        step(read_op(first, case_number));
      end else begin
        step(write_op(first, case_number));
        step(read_op(first, case_number));
      end
      repeat (round % 3) step(between_op(1'b1, WRITE_SAME, first, case_number));
      step(read_op(same_bank_address(first), case_number));
      repeat (3) step(idle_op(case_number));
    end
  endtask

  initial begin
    finished = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    take_checks = 0;
    held_checks = 0;
    foreach (known[row]) known[row] = 1'b0;
    pipe[0].valid = 1'b0;
    pipe[1].valid = 1'b0;
    taken.valid = 1'b0;
    shown_valid = 1'b0;
    hot = {address_t'(0), address_t'(DEPTH - 1)};
    for (int bank = 0; bank < BANKS; bank++) begin
      int last;
      last = (bank + 1) * BANK_ROWS < DEPTH ? (bank + 1) * BANK_ROWS - 1 : DEPTH - 1;
      hot.push_back(address_t'(bank * BANK_ROWS));
      hot.push_back(address_t'(last));
    end
    repeat (4) hot.push_back(any_address());

    hold = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fill_and_read_back();
    hold_sweep();
    read_with_write();
    random_mix(random_cycles / 2, 1000);
    reset_in_traffic();
    random_mix(random_cycles - random_cycles / 2, 2000);
    repeat (8) step(idle_op(0));

    checks = take_checks;
    $display("%0dx%0d %s: %0d takes and %0d held cycles checked over %0d cycles, %0d errors",
             DEPTH, WIDTH, MACROS ? "macros" : "flops", take_checks, held_checks, cycle, errors);
    finished = 1'b1;
  end

endmodule

module tb_jt_ram_1rw;

  localparam int BENCHES = 8;

  logic clk = 1'b0;
  always #1 clk = !clk;

  int random_cycles;
  logic [BENCHES-1:0] finished;
  int errors[BENCHES];
  int checks[BENCHES];

  initial if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 20000;

  // FLOPS
  jt_ram_1rw_bench #(
      .DEPTH(64),
      .WIDTH(39)
  ) u_flops (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[0]),
      .errors       (errors[0]),
      .checks       (checks[0])
  );

  jt_ram_1rw_bench #(
      .DEPTH(105),
      .WIDTH(39)
  ) u_flops_full (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[1]),
      .errors       (errors[1]),
      .checks       (checks[1])
  );

  // ONE BANK
  jt_ram_1rw_bench #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_one_macro (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[2]),
      .errors       (errors[2]),
      .checks       (checks[2])
  );

  jt_ram_1rw_bench #(
      .DEPTH(2048),
      .WIDTH(78)
  ) u_two_columns (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[3]),
      .errors       (errors[3]),
      .checks       (checks[3])
  );

  jt_ram_1rw_bench #(
      .DEPTH(128),
      .WIDTH(40)
  ) u_short_bank (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[4]),
      .errors       (errors[4]),
      .checks       (checks[4])
  );

  // SEVERAL BANKS
  jt_ram_1rw_bench #(
      .DEPTH(8192),
      .WIDTH(39)
  ) u_four_banks (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[5]),
      .errors       (errors[5]),
      .checks       (checks[5])
  );

  jt_ram_1rw_bench #(
      .DEPTH(6144),
      .WIDTH(40)
  ) u_three_banks (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[6]),
      .errors       (errors[6]),
      .checks       (checks[6])
  );

  jt_ram_1rw_bench #(
      .DEPTH(3000),
      .WIDTH(20)
  ) u_partial_bank (
      .clk          (clk),
      .random_cycles(random_cycles),
      .finished     (finished[7]),
      .errors       (errors[7]),
      .checks       (checks[7])
  );

  // Cycle watchdog
  initial begin
    repeat (4 * random_cycles + 200000) @(posedge clk);
    $fatal(1, "cycle watchdog: the benches did not finish");
  end

  initial begin
    string name;
    int total_errors;
    int total_checks;
    total_errors = 0;
    total_checks = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "jt_ram_1rw";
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
