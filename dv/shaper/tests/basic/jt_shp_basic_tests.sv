// Directed top-level tests of the shaper: bring-up, registers, commands and exact rates.

// One shaped queue with a known packet train.
class jt_shp_smoke_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [31:0] data;
    jt_shp_readback_s result;
    env.bring_up();
    env.peek(JT_SHP_REG_ID, data);
    env.peek(JT_SHP_REG_BUILD, data);
    env.commit(JT_SHP_TARGET_PORT, 0, env.profile_unshaped());
    env.commit(JT_SHP_TARGET_NODE, 0, env.profile_rate(2.0, 5000, 4));
    env.commit(JT_SHP_TARGET_QUEUE, 5, env.profile_rate(0.5, 2000, 0));
    for (int packet = 0; packet < 20; packet++) env.qm.push_packet(5, 1000, env.cycle());
    env.wait_cycles(20 * 2000 + 2000);
    env.read_entity(JT_SHP_TARGET_QUEUE, 5, result);
    if (env.sb.dequeues != 20) env.fail($sformatf("%0d dequeues, 20 expected", env.sb.dequeues));
    env.final_check();
  endtask
endclass

// Access rules: unmapped offsets, read-only registers, strobes, reserved bits and commands.
class jt_shp_registers_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  task expect_write(int offset, bit [31:0] data, bit [3:0] strobe, bit [1:0] expected);
    bit [1:0] resp;
    env.write_reg(offset, data, strobe, resp);
    if (resp != expected)
      env.fail($sformatf("write 0x%08h to 0x%03h (strobe %b) answered %0d, expected %0d", data,
                         offset, strobe, resp, expected));
  endtask

  virtual task run();
    bit [31:0] data;
    bit [1:0] resp;
    bit okay;
    int unmapped[] = '{'h001, 'h002, 'h003, 'h01C, 'h024, 'h03C, 'h050, 'h07C, 'h0A0, 'h100, 'h800,
                       'hFFC, 'h041, 'h09E};
    int read_only[] = '{JT_SHP_REG_ID, JT_SHP_REG_BUILD, JT_SHP_REG_STATUS, JT_SHP_REG_TIME_LO,
                        JT_SHP_REG_TIME_HI, JT_SHP_REG_READ_INTERVAL, JT_SHP_REG_READ_TAT_HI,
                        JT_SHP_REG_READ_FLAGS};

    // DURING INIT
    while (env.in_reset) env.wait_cycles(1);
    env.peek(JT_SHP_REG_STATUS, data);
    env.command(JT_SHP_OP_READ, JT_SHP_TARGET_QUEUE, 0, okay);
    if (okay) env.fail("command accepted during init");
    env.wait_init();

    // RESET VALUES AND READ-ONLY REGISTERS
    for (int offset = 0; offset < 'h100; offset += 4)
    if (jt_shp_env::mapped(offset)) env.read_reg(offset, data, resp);
    foreach (unmapped[position]) begin
      env.read_reg(unmapped[position], data, resp);
      expect_write(unmapped[position], $urandom, 4'hF, 2'b10);
    end
    foreach (read_only[position]) expect_write(read_only[position], $urandom, 4'hF, 2'b10);

    // STROBES AND RESERVED BITS
    expect_write(JT_SHP_REG_PROFILE_INTERVAL, 32'h0501_2345, 4'hF, 2'b00);
    expect_write(JT_SHP_REG_PROFILE_INTERVAL, 32'h0000_0001, 4'h7, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_INTERVAL, 32'h0004_0000, 4'hF, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_INTERVAL, 32'h2000_0000, 4'hF, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_TOLERANCE_LO, 32'hDEAD_BEEF, 4'hF, 2'b00);
    expect_write(JT_SHP_REG_PROFILE_TOLERANCE_LO, 32'h0, 4'h0, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_TOLERANCE_HI, 32'h0000_0ABC, 4'hF, 2'b00);
    expect_write(JT_SHP_REG_PROFILE_TOLERANCE_HI, 32'h0000_1000, 4'hF, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_CONTROL, 32'h0000_2101, 4'hF, 2'b00);
    expect_write(JT_SHP_REG_PROFILE_CONTROL, 32'h0000_0002, 4'hF, 2'b10);
    expect_write(JT_SHP_REG_PROFILE_CONTROL, 32'h0000_4000, 4'hF, 2'b10);
    expect_write(JT_SHP_REG_COMMAND, 32'h0010_0000, 4'hE, 2'b10);
    for (int offset = 'h40; offset <= 'h4C; offset += 4) env.read_reg(offset, data, resp);

    // COMMANDS
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(0, 0, 0), 4'hF, 2'b10);
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(4, 0, 0), 4'hF, 2'b10);
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(7, 1, 0), 4'hF, 2'b10);
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(3, 3, 0), 4'hF, 2'b10);
    if (env.num_queues < 4096)
      expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(3, 0, env.num_queues), 4'hF,
                   2'b10);
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(3, 1, env.num_nodes), 4'hF, 2'b10);
    env.read_reg(JT_SHP_REG_COMMAND, data, resp);

    // Reserved command bits are ignored and read back as zero.
    env.write_reg(JT_SHP_REG_COMMAND, 32'hFF8C_F000 | jt_shp_env::command_data(3, 1, 1), 4'hF,
                  resp);
    if (resp != 2'b00) env.fail("read command with reserved bits refused");
    else env.finish_command();
    env.read_reg(JT_SHP_REG_COMMAND, data, resp);

    // A command while another runs is refused. Fixed timing keeps the second write within the
    // cycles where the first is certainly busy.
    env.host.random_timing = 0;
    env.write_reg(JT_SHP_REG_COMMAND, jt_shp_env::command_data(3, 0, 1), 4'hF, resp);
    if (resp != 2'b00) env.fail("read command refused");
    expect_write(JT_SHP_REG_COMMAND, jt_shp_env::command_data(3, 0, 2), 4'hF, 2'b10);
    env.finish_command();
    env.host.random_timing = 1;

    // The port ignores the index.
    env.command(JT_SHP_OP_READ, JT_SHP_TARGET_PORT, 4095, okay);
    if (!okay) env.fail("port read with index 4095 refused");

    // TIME AND COUNTS
    repeat (3) begin
      env.read_reg(JT_SHP_REG_TIME_LO, data, resp);
      env.read_reg(JT_SHP_REG_TIME_HI, data, resp);
    end
    env.check_counts(1);
    for (int offset = 0; offset < 'h100; offset += 4)
    if (jt_shp_env::mapped(offset)) env.read_reg(offset, data, resp);
    env.final_check();
  endtask
endclass

// A staged profile changed after its commit is accepted does not reach that commit.
class jt_shp_staged_copy_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [1:0] resp;
    jt_shp_readback_s result;
    env.bring_up();
    env.commit(JT_SHP_TARGET_NODE, 2, env.profile_unshaped());
    env.stage(env.profile_rate(0.25, 300, -5));
    env.host.random_timing = 0;
    env.write_reg(JT_SHP_REG_COMMAND, jt_shp_env::command_data(JT_SHP_OP_COMMIT_REFILL,
                                                                 JT_SHP_TARGET_QUEUE, 33), 4'hF,
                  resp);
    env.poke(JT_SHP_REG_PROFILE_INTERVAL, 32'h0100_0001);
    env.poke(JT_SHP_REG_PROFILE_CONTROL, 32'h0000_0000);
    env.finish_command();
    env.host.random_timing = 1;
    for (int packet = 0; packet < 10; packet++) env.qm.push_packet(33, 200, env.cycle());
    env.wait_cycles(10 * 800 + 1000);
    env.read_entity(JT_SHP_TARGET_QUEUE, 33, result);
    if (env.sb.dequeues != 10) env.fail($sformatf("%0d dequeues, 10 expected", env.sb.dequeues));
    env.final_check();
  endtask
endclass

// Heads taken during init wait for a commit. Reset with a head in its first cycle.
class jt_shp_init_heads_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    for (int queue = 0; queue < 16; queue++) begin
      env.qm.push_packet(queue, 100 + queue, 0);
      env.qm.push_packet(queue, 64, 0);
    end
    env.bring_up();
    env.configure_all(JT_SHP_RATE_UNSHAPED, 16);
    env.wait_cycles(200);
    if (env.sb.dequeues != 32) env.fail($sformatf("%0d dequeues, 32 expected", env.sb.dequeues));
    for (int queue = 0; queue < 16; queue++) env.qm.push_packet(queue, 300, env.cycle());
    env.reset_dut(2, 1);
    env.wait_init();
    env.configure_all(JT_SHP_RATE_UNSHAPED, 16);
    env.wait_cycles(200);
    env.final_check();
  endtask
endclass

function automatic jt_shp_test_base jt_shp_basic_test_create(string name, jt_shp_env env);
  jt_shp_smoke_test smoke_test;
  jt_shp_registers_test registers_test;
  jt_shp_staged_copy_test staged_copy_test;
  jt_shp_init_heads_test init_heads_test;
  case (name)
    "smoke": begin
      smoke_test = new(env);
      return smoke_test;
    end
    "registers": begin
      registers_test = new(env);
      return registers_test;
    end
    "staged_copy": begin
      staged_copy_test = new(env);
      return staged_copy_test;
    end
    "init_heads": begin
      init_heads_test = new(env);
      return init_heads_test;
    end
    default: return null;
  endcase
endfunction
