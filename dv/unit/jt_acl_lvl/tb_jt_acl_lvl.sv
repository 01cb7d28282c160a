module tb_jt_acl_lvl;
  import jt_acl_pkg::*;

  // CONFIGURATIONS
  // Three levels (flops, one macro bank, two banks) and two roots. All run at
  // once unless +config=N picks one.
  localparam int CONFIGS = 5;
  localparam int CONFIG_LEVEL[CONFIGS] = '{1, 2, 4, 0, 0};
  localparam int CONFIG_LEVELS[CONFIGS] = '{2, 4, 4, 2, 4};
  localparam int CONFIG_LISTS[CONFIGS] = '{4, 16, 256, 4, 256};
  localparam int CONFIG_SIZE[CONFIGS] = '{16, 512, 4096, 16, 4096};

  localparam int MIX_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 12;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int MIN_CHECKED_LOOKUPS = 2000;

  // SPECIFICATION LAYOUT
  localparam int KEY_BITS = 104;
  localparam int NODE_BITS = 74;
  localparam int ROOT_BITS = 122;  // in memory, the enable is bit 122 of the entry
  localparam int COUNT_LSB = 2;
  localparam int POSITION_LSB = 6;
  localparam int POSITION_BITS = 7;
  localparam int BASE_LSB = 62;
  localparam int DEFAULT_LSB = 74;
  localparam int MASK_LSB = 90;
  localparam int ENABLE_BIT = 122;

  typedef enum int {
    PHASE_FILL,
    PHASE_MIX,
    PHASE_DRAIN
  } phase_e;

  // What the output register must hold for one slot
  typedef struct {
    slot_t              slot;
    bit                 whole_walk;        // walk compared as a whole
    walk_t              walk;
    bit                 use_global;
    bit                 check_default;
    bit [15:0]          default_result;
    bit                 check_entry;
    bit [NODE_BITS-1:0] entry;
    bit                 check_kind_empty;
    bit                 check_child;
    bit [11:0]          child;
    bit [31:0]          spill_mask;
    bit                 read_due;          // a read of this table completes at home + 3
    bit [255:0]         read_data;
    bit                 closes;            // the command stops being open at home + 3
  } expect_t;

  logic   clk;
  longint cycle;
  int     selected;
  bit     config_enable     [CONFIGS];
  bit     config_done       [CONFIGS];
  int     config_errors     [CONFIGS];
  int     config_lookups    [CONFIGS];
  int     config_children   [CONFIGS];
  int     config_completions[CONFIGS];
  int     config_outputs    [CONFIGS];
  int     config_missing    [CONFIGS];

  initial clk = 1'b0;
  always #2 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial cycle = 0;

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int LEVEL = CONFIG_LEVEL[config_index];
    localparam int LEVELS = CONFIG_LEVELS[config_index];
    localparam int NUM_LISTS = CONFIG_LISTS[config_index];
    localparam int LEVEL_SIZE = CONFIG_SIZE[config_index];
    localparam bit IS_ROOT = LEVEL == 0;
    localparam int DEPTH = IS_ROOT ? NUM_LISTS : LEVEL_SIZE;

    // DUT PORTS
    logic                        rst_n;
    logic                        hold;
    slot_t                       up_lvl_slot;
    walk_t                       up_lvl_walk;
    logic        [  STAGE_W-1:0] csr_lvl_data;
    slot_t                       lvl_down_slot;
    walk_t                       lvl_down_walk;
    logic        [MAX_SPILL-1:0] lvl_spl_mask;
    completion_t                 lvl_csr_completion;

    // MODEL STATE
    bit          [ROOT_BITS-1:0] image               [DEPTH];
    bit                          written             [DEPTH];
    bit                          list_enable         [DEPTH];
    int                          last_write_cycle    [DEPTH];
    expect_t                     pipe                [  1:4];
    bit                          advanced;
    bit                          command_open;
    int                          command_gap;
    bit                          command_write_here;
    int                          fill_index;
    int                          last_written;
    int                          errors;
    int                          lookups_checked;
    int                          children_checked;
    int                          completions_checked;
    int                          outputs_checked;
    int                          unheld_cycles;
    int                          coverage            [string];

    jt_acl_lvl #(
        .LEVEL     (LEVEL),
        .LEVELS    (LEVELS),
        .NUM_LISTS (NUM_LISTS),
        .LEVEL_SIZE(LEVEL_SIZE)
    ) u_lvl (
        .clk               (clk),
        .rst_n             (rst_n),
        .down_acl_hold     (hold),
        .up_lvl_slot       (up_lvl_slot),
        .up_lvl_walk       (up_lvl_walk),
        .csr_lvl_data      (csr_lvl_data),
        .lvl_down_slot     (lvl_down_slot),
        .lvl_down_walk     (lvl_down_walk),
        .lvl_spl_mask      (lvl_spl_mask),
        .lvl_csr_completion(lvl_csr_completion)
    );

    function automatic void hit(string name);
      if (coverage.exists(name)) coverage[name]++;
      else coverage[name] = 1;
    endfunction

    function automatic void fail(string message);
      errors++;
      $error("level %0d size %0d lists %0d, cycle %0d: %s", LEVEL, LEVEL_SIZE, NUM_LISTS, cycle,
             message);
    endfunction

    // INDEPENDENT GATHER
    // From the specification: key bit 0 is source address bit 0, index bit i
    // is the key bit at position i for i below min(count, 8), positions of
    // 104 and above read as zero, and the child is (base + index) modulo the
    // level size.
    function automatic bit [KEY_BITS-1:0] key_vector(slot_t slot);
      bit [KEY_BITS-1:0] vector;
      vector[31:0]   = slot.key.src_addr;
      vector[63:32]  = slot.key.dst_addr;
      vector[79:64]  = slot.key.src_port;
      vector[95:80]  = slot.key.dst_port;
      vector[103:96] = slot.key.protocol;
      return vector;
    endfunction

    function automatic int gathered_index(bit [NODE_BITS-1:0] word, bit [KEY_BITS-1:0] key);
      int count;
      int index;
      int position;
      count = int'(word[COUNT_LSB+:4]);
      if (count > 8) count = 8;
      index = 0;
      for (int i = 0; i < count; i++) begin
        position = int'(word[POSITION_LSB+POSITION_BITS*i+:POSITION_BITS]);
        if (position < KEY_BITS && key[position]) index += 1 << i;
      end
      return index;
    endfunction

    function automatic int child_of(bit [NODE_BITS-1:0] word, bit [KEY_BITS-1:0] key);
      int base;
      base = int'(word[BASE_LSB+:12]);
      return (base + gathered_index(word, key)) % LEVEL_SIZE;
    endfunction

    function automatic void note_gather(bit [NODE_BITS-1:0] word, bit [KEY_BITS-1:0] key);
      int count;
      int base;
      count = int'(word[COUNT_LSB+:4]);
      base  = int'(word[BASE_LSB+:12]);
      if (count == 0) hit("count_zero");
      else if (count > 8) hit("count_above_eight");
      else hit("count_one_to_eight");
      for (int i = 0; i < count && i < 8; i++) begin
        if (int'(word[POSITION_LSB+POSITION_BITS*i+:POSITION_BITS]) >= KEY_BITS) begin
          hit("position_beyond_key");
          break;
        end
      end
      if (base % LEVEL_SIZE + gathered_index(word, key) >= LEVEL_SIZE) hit("child_wraps");
      if (base >= LEVEL_SIZE) hit("base_above_size");
    endfunction

    // RANDOM ENTRIES
    function automatic bit [NODE_BITS-1:0] random_node_word();
      bit [NODE_BITS-1:0] word;
      int roll;
      int count;
      int position;
      int base;
      word = {$urandom(), $urandom(), $urandom()};
      roll = $urandom_range(99);
      if (roll < 55) word[1:0] = 2'd1;
      else if (roll < 75) word[1:0] = 2'd2;
      else if (roll < 90) word[1:0] = 2'd0;
      else word[1:0] = 2'd3;
      if (word[1:0] == 2'd1) begin
        roll = $urandom_range(99);
        if (roll < 10) count = 0;
        else if (roll < 65) count = $urandom_range(8, 1);
        else count = $urandom_range(15, 9);
        word[COUNT_LSB+:4] = 4'(count);
        for (int i = 0; i < 8; i++) begin
          roll = $urandom_range(99);
          if (roll < 75) position = $urandom_range(KEY_BITS - 1);
          else if (roll < 88) position = $urandom_range(127, KEY_BITS);
          else begin
            case ($urandom_range(
                3
            ))
              0: position = 0;
              1: position = KEY_BITS - 1;
              2: position = KEY_BITS;
              default: position = 127;
            endcase
          end
          word[POSITION_LSB+POSITION_BITS*i+:POSITION_BITS] = 7'(position);
        end
        roll = $urandom_range(99);
        if (roll < 35) base = $urandom_range(4095);
        else if (roll < 70) begin
          base = LEVEL_SIZE - 1 - $urandom_range(LEVEL_SIZE > 256 ? 255 : LEVEL_SIZE - 1);
          base += LEVEL_SIZE * $urandom_range(4096 / LEVEL_SIZE - 1);
        end else base = 4095 - $urandom_range(255);
        word[BASE_LSB+:12] = 12'(base);
      end
      return word;
    endfunction

    function automatic bit [ROOT_BITS-1:0] random_root_word();
      bit [ROOT_BITS-1:0] word;
      word = {$urandom(), $urandom(), $urandom(), $urandom()};
      word[NODE_BITS-1:0] = random_node_word();
      if ($urandom_range(3) == 0) word[MASK_LSB+:32] = '0;
      return word;
    endfunction

    function automatic bit [STAGE_W-1:0] random_data();
      bit [STAGE_W-1:0] data;
      for (int word = 0; word < STAGE_W / 32; word++) data[32*word+:32] = $urandom();
      return data;
    endfunction

    function automatic void random_key(ref slot_t slot);
      int roll;
      slot.key.src_addr = $urandom();
      slot.key.dst_addr = $urandom();
      slot.key.src_port = 16'($urandom());
      slot.key.dst_port = 16'($urandom());
      slot.key.protocol = 8'($urandom());
      roll = $urandom_range(19);
      if (roll == 0) slot.key = '0;
      else if (roll == 1) slot.key = '1;
      slot.tag = 16'($urandom());
    endfunction

    // SLOT CHOICE
    function automatic int random_index();
      int roll;
      roll = $urandom_range(9);
      if (roll == 0) return DEPTH - 1;
      if (roll == 1) return 0;
      return $urandom_range(DEPTH - 1);
    endfunction

    task automatic place_command(bit read, int target, int index);
      bit [STAGE_W-1:0] data;
      data = random_data();
      if (!read && IS_ROOT) begin
        data[ROOT_BITS-1:0] = random_root_word();
        data[ENABLE_BIT] = $urandom_range(9) < 7;
      end else if (!read) begin
        data[NODE_BITS-1:0] = random_node_word();
      end
      up_lvl_slot = '0;
      up_lvl_slot.kind = SLOT_COMMAND;
      up_lvl_slot.command.read = read;
      up_lvl_slot.command.target = table_e'(target);
      up_lvl_slot.command.index = 16'(index);
      up_lvl_walk = '0;
      csr_lvl_data = data;
      command_open = 1'b1;
    endtask

    function automatic int other_table();
      int target;
      do target = $urandom_range(7); while (target == LEVEL);
      return target;
    endfunction

    task automatic place_lookup();
      int roll;
      up_lvl_slot = '0;
      up_lvl_slot.kind = SLOT_LOOKUP;
      random_key(up_lvl_slot);
      up_lvl_walk.use_global = 1'($urandom());
      up_lvl_walk.default_result = 16'($urandom());
      up_lvl_walk.entry = random_node_word();
      up_lvl_walk.child = 12'($urandom());
      if (IS_ROOT) begin
        roll = $urandom_range(99);
        if (NUM_LISTS < 256 && roll < 20) begin
          up_lvl_slot.list = 8'($urandom_range(255, NUM_LISTS));
        end else if (roll < 30) begin
          up_lvl_slot.list = 8'(last_written);
        end else begin
          up_lvl_slot.list = 8'($urandom_range(NUM_LISTS - 1));
        end
        up_lvl_slot.list_error = int'(up_lvl_slot.list) >= NUM_LISTS;
      end else begin
        up_lvl_slot.list = 8'($urandom());
        roll = $urandom_range(99);
        if (roll < 65) begin
          up_lvl_walk.entry[1:0] = 2'd1;
          up_lvl_walk.child = 12'(roll < 10 ? last_written : random_index());
        end else if (up_lvl_walk.entry[1:0] == 2'd1) begin
          case ($urandom_range(
              2
          ))
            0: up_lvl_walk.entry[1:0] = 2'd0;
            1: up_lvl_walk.entry[1:0] = 2'd2;
            default: up_lvl_walk.entry[1:0] = 2'd3;
          endcase
        end
      end
    endtask

    task automatic place_idle();
      up_lvl_slot = '0;
      up_lvl_walk = '0;
      // Garbage in an idle slot must be carried, never acted on.
      if ($urandom_range(3) == 0) begin
        up_lvl_slot = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        up_lvl_slot.kind = SLOT_IDLE;
        up_lvl_walk = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    endtask

    task automatic choose_slot(phase_e phase);
      int roll;
      bit may_command;
      may_command = !command_open && command_gap == 0;
      roll = $urandom_range(99);
      case (phase)
        PHASE_FILL: begin
          if (may_command && fill_index < DEPTH && roll < 60) begin
            place_command(1'b0, LEVEL, fill_index);
            fill_index++;
          end else place_idle();
        end
        PHASE_MIX: begin
          if (may_command && roll < 12) place_command(1'b0, LEVEL, random_index());
          else if (may_command && roll < 20) place_command(1'b1, LEVEL, random_index());
          else if (may_command && roll < 24) begin
            place_command(1'($urandom()), other_table(), $urandom_range(65535));
          end else if (roll < 85) place_lookup();
          else place_idle();
        end
        default: place_idle();
      endcase
    endtask

    // MODEL OF ONE UNHELD EDGE
    function automatic expect_t expect_of(slot_t slot, walk_t walk);
      expect_t e;
      bit [KEY_BITS-1:0] key;
      bit [NODE_BITS-1:0] word;
      int list;
      int index;
      e = '{default: '0};
      e.slot = slot;
      key = key_vector(slot);

      // Commands
      if (slot.kind == SLOT_COMMAND) begin
        index = int'(slot.command.index);
        if (int'(slot.command.target) == LEVEL) begin
          if (slot.command.read) begin
            e.read_due = 1'b1;
            e.closes   = 1'b1;
            if (!written[index]) fail($sformatf("bench read entry %0d before writing it", index));
            e.read_data = '0;
            if (IS_ROOT) begin
              e.read_data[ROOT_BITS-1:0] = image[index];
              e.read_data[ENABLE_BIT] = list_enable[index];
            end else begin
              e.read_data[NODE_BITS-1:0] = image[index][NODE_BITS-1:0];
            end
            hit("command_read");
          end
        end else begin
          e.closes = 1'b1;
          hit("other_table_command");
        end
      end

      // Root
      if (IS_ROOT) begin
        e.whole_walk = slot.kind != SLOT_LOOKUP;
        e.walk = '0;
        if (slot.kind == SLOT_LOOKUP) begin
          list = int'(slot.list);
          if (list >= NUM_LISTS || !list_enable[list]) begin
            e.use_global = 1'b1;
            e.check_kind_empty = 1'b1;
            hit(list >= NUM_LISTS ? "list_out_of_range" : "list_disabled");
          end else begin
            if (!written[list]) fail($sformatf("bench looked up list %0d before writing it", list));
            word = image[list][NODE_BITS-1:0];
            e.check_default = 1'b1;
            e.default_result = image[list][DEFAULT_LSB+:16];
            e.check_entry = 1'b1;
            e.entry = word;
            e.spill_mask = image[list][MASK_LSB+:32];
            if (word[1:0] == 2'd1) begin
              e.check_child = 1'b1;
              e.child = 12'(child_of(word, key));
              note_gather(word, key);
            end
            hit("list_live");
          end
        end
        return e;
      end

      // Level
      if (slot.kind == SLOT_LOOKUP && walk.entry[1:0] == 2'd1) begin
        index = int'(walk.child);
        if (!written[index]) fail($sformatf("bench walked to entry %0d before writing it", index));
        if (cycle - last_write_cycle[index] <= 4) hit("lookup_right_after_write");
        word = image[index][NODE_BITS-1:0];
        e.use_global = walk.use_global;
        e.check_default = 1'b1;
        e.default_result = walk.default_result;
        e.check_entry = 1'b1;
        e.entry = word;
        case (word[1:0])
          2'd1: begin
            e.check_child = 1'b1;
            e.child = 12'(child_of(word, key));
            note_gather(word, key);
          end
          2'd2: hit("leaf_read");
          2'd0: hit("empty_read");
          default: hit("reserved_read");
        endcase
      end else begin
        e.whole_walk = 1'b1;
        e.walk = walk;
        if (slot.kind == SLOT_LOOKUP) begin
          case (walk.entry[1:0])
            2'd2: hit("leaf_passes");
            2'd0: hit("empty_passes");
            default: hit("reserved_passes");
          endcase
        end
      end
      return e;
    endfunction

    task automatic process_edge();
      expect_t e;
      int index;
      if (pipe[3].closes) begin
        command_open = 1'b0;
        command_gap  = $urandom_range(4, 2);
      end
      e = expect_of(up_lvl_slot, up_lvl_walk);
      if (command_write_here) begin
        index = int'(up_lvl_slot.command.index);
        image[index] = csr_lvl_data[ROOT_BITS-1:0];
        if (IS_ROOT) list_enable[index] = csr_lvl_data[ENABLE_BIT];
        written[index] = 1'b1;
        last_write_cycle[index] = int'(cycle);
        last_written = index;
        command_open = 1'b0;
        command_gap = $urandom_range(4, 2);
        hit("command_write");
      end
      pipe[4] = pipe[3];
      pipe[3] = pipe[2];
      pipe[2] = pipe[1];
      pipe[1] = e;
    endtask

    // CHECKS
    task automatic check_outputs();
      expect_t e;
      e = pipe[4];
      outputs_checked++;
      if (lvl_down_slot !== e.slot) begin
        fail($sformatf("slot %h, expected %h", lvl_down_slot, e.slot));
      end
      if (lvl_spl_mask !== MAX_SPILL'(e.spill_mask)) begin
        fail($sformatf("spill mask %h, expected %h", lvl_spl_mask, e.spill_mask));
      end
      if (e.whole_walk) begin
        if (lvl_down_walk !== e.walk) begin
          fail($sformatf("walk %h, expected to pass as %h", lvl_down_walk, e.walk));
        end
      end else begin
        lookups_checked++;
        if (lvl_down_walk.use_global !== e.use_global) begin
          fail($sformatf("use_global %b, expected %b", lvl_down_walk.use_global, e.use_global));
        end
        if (e.check_default && lvl_down_walk.default_result !== e.default_result) begin
          fail($sformatf("default %h, expected %h", lvl_down_walk.default_result, e.default_result
               ));
        end
        if (e.check_entry && lvl_down_walk.entry !== e.entry) begin
          fail($sformatf("entry %h, expected %h", lvl_down_walk.entry, e.entry));
        end
        if (e.check_kind_empty && lvl_down_walk.entry.kind !== KIND_EMPTY) begin
          fail($sformatf("entry kind %0d, expected empty", lvl_down_walk.entry.kind));
        end
        if (e.check_child) begin
          children_checked++;
          if (lvl_down_walk.child !== e.child) begin
            fail($sformatf(
                 "child %0d, expected %0d for entry %h", lvl_down_walk.child, e.child, e.entry));
          end
        end
      end
    endtask

    task automatic check_completion();
      bit done;
      bit [STAGE_W-1:0] data;
      done = 1'b0;
      data = '0;
      if (!hold && command_write_here) done = 1'b1;
      if (!hold && pipe[3].read_due) begin
        done = 1'b1;
        data = pipe[3].read_data;
        if (!IS_ROOT || pipe[3].read_data[ENABLE_BIT] == 1'b0) hit("read_done");
        else hit("read_done_enabled");
      end
      if (hold && pipe[3].read_due) hit("read_held_at_data");
      if (lvl_csr_completion.done !== done) begin
        fail($sformatf("completion done %b, expected %b", lvl_csr_completion.done, done));
      end else if (done) begin
        completions_checked++;
        if (lvl_csr_completion.data !== data) begin
          fail($sformatf("completion data %h, expected %h", lvl_csr_completion.data, data));
        end
      end
    endtask

    // ONE CYCLE
    task automatic step(phase_e phase, bit reset_now);
      command_t kept_command;
      @(negedge clk);
      check_outputs();
      if (command_gap > 0) command_gap--;

      if (reset_now) begin
        rst_n = 1'b0;
        up_lvl_slot = '0;
        up_lvl_walk = '0;
        hold = 1'($urandom());
        kept_command = pipe[4].slot.command;
        for (int stage = 1; stage <= 4; stage++) pipe[stage] = '{default: '0};
        // The output command has no reset. It keeps its value through a held
        // reset and takes the cleared slot of home + 3 at an unheld edge.
        if (hold) pipe[4].slot.command = kept_command;
        command_open = 1'b0;
        command_gap  = 0;
        for (int index = 0; index < DEPTH; index++) list_enable[index] = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
        hit("reset_in_traffic");
        advanced = 1'b1;
      end

      if (advanced) choose_slot(phase);
      if ($urandom_range(99) < 25) hold = 1'b1;
      else if (hold && $urandom_range(99) < 50) hold = 1'b1;
      else hold = 1'b0;
      if (!command_open) csr_lvl_data = random_data();

      command_write_here = up_lvl_slot.kind == SLOT_COMMAND &&
          int'(up_lvl_slot.command.target) == LEVEL && !up_lvl_slot.command.read;
      #1;
      check_completion();
      if (!hold) begin
        process_edge();
        unheld_cycles++;
      end else hit("held_cycle");
      advanced = !hold;
    endtask

    initial begin : run
      int reset_cycle;
      rst_n = 1'b0;
      hold = 1'b0;
      up_lvl_slot = '0;
      up_lvl_walk = '0;
      csr_lvl_data = '0;
      for (int stage = 1; stage <= 4; stage++) pipe[stage] = '{default: '0};
      for (int index = 0; index < DEPTH; index++) begin
        written[index] = 1'b0;
        list_enable[index] = 1'b0;
        last_write_cycle[index] = -100;
      end
      command_open = 1'b0;
      command_gap  = 0;
      fill_index   = 0;
      last_written = 0;
      wait (config_enable[config_index]);
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      advanced = 1'b1;

      // Every entry is written before the first lookup.
      while (fill_index < DEPTH || command_open) step(PHASE_FILL, 1'b0);
      repeat (DRAIN_CYCLES) step(PHASE_DRAIN, 1'b0);

      reset_cycle = $urandom_range(MIX_CYCLES - 100, 100);
      for (int mix = 0; mix < MIX_CYCLES; mix++) step(PHASE_MIX, mix == reset_cycle);
      repeat (DRAIN_CYCLES) step(PHASE_DRAIN, 1'b0);

      // COVERAGE
      foreach (coverage[name]) begin
        $display("level %0d size %0d lists %0d: %s %0d", LEVEL, LEVEL_SIZE, NUM_LISTS, name,
                 coverage[name]);
      end
      config_missing[config_index] = 0;
      begin
        string needed[$];
        needed = '{
            "command_write",
            "command_read",
            "other_table_command",
            "held_cycle",
            "read_held_at_data",
            "reset_in_traffic",
            "count_zero",
            "count_one_to_eight",
            "count_above_eight",
            "position_beyond_key",
            "child_wraps"
        };
        if (IS_ROOT) begin
          needed.push_back("list_live");
          needed.push_back("list_disabled");
          needed.push_back("read_done_enabled");
          if (NUM_LISTS < 256) needed.push_back("list_out_of_range");
        end else begin
          needed.push_back("leaf_read");
          needed.push_back("empty_read");
          needed.push_back("reserved_read");
          needed.push_back("leaf_passes");
          needed.push_back("empty_passes");
          needed.push_back("reserved_passes");
          needed.push_back("lookup_right_after_write");
        end
        if (LEVEL_SIZE < 4096) needed.push_back("base_above_size");
        foreach (needed[item]) begin
          if (!coverage.exists(needed[item])) begin
            $error("level %0d size %0d lists %0d: case %s never seen", LEVEL, LEVEL_SIZE,
                   NUM_LISTS, needed[item]);
            config_missing[config_index]++;
          end
        end
      end

      config_errors[config_index] = errors;
      config_lookups[config_index] = lookups_checked;
      config_children[config_index] = children_checked;
      config_completions[config_index] = completions_checked;
      config_outputs[config_index] = outputs_checked;
      config_done[config_index] = 1'b1;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: bench still running at cycle %0d", cycle);
  end

  initial begin
    int errors;
    int short_runs;
    if (!$value$plusargs("config=%d", selected)) selected = -1;
    if (selected >= CONFIGS) $fatal(1, "no configuration %0d", selected);
    for (int index = 0; index < CONFIGS; index++) begin
      config_enable[index] = selected < 0 || selected == index;
      config_done[index]   = !config_enable[index];
    end
    wait (config_done.and() == 1'b1);

    errors = 0;
    short_runs = 0;
    for (int index = 0; index < CONFIGS; index++) begin
      if (!config_enable[index]) continue;
      $display("level %0d size %0d lists %0d: %0d outputs, %0d lookups, %0d children checked",
               CONFIG_LEVEL[index], CONFIG_SIZE[index], CONFIG_LISTS[index], config_outputs[index],
               config_lookups[index], config_children[index]);
      $display(
          "level %0d size %0d lists %0d: %0d completions checked, %0d errors, %0d cases missing",
          CONFIG_LEVEL[index], CONFIG_SIZE[index], CONFIG_LISTS[index], config_completions[index],
          config_errors[index], config_missing[index]);
      errors += config_errors[index] + config_missing[index];
      if (config_lookups[index] < MIN_CHECKED_LOOKUPS || config_completions[index] == 0) begin
        $error("level %0d size %0d: too few checks", CONFIG_LEVEL[index], CONFIG_SIZE[index]);
        short_runs++;
      end
    end
    if (errors == 0 && short_runs == 0) $display("PASSED");
    else $error("FAILED with %0d errors", errors + short_runs);
    $finish;
  end

endmodule
