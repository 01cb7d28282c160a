// REFUSED WRITES
// Every writable register is given a value that a write would change, ERROR_COUNT by
// out-of-range keys, and is then written with each partial strobe, idle and under traffic. A
// refused write must leave its register, and every other, as it was.
class jt_acl_refused_writes_test extends jt_acl_limit_base;
  bit [11:0] offsets[$];

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  task refused_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe);
    bit [1:0] response;
    env.write_register(offset, data, response, strobe);
    if (response != 2'b10)
      env.fail($sformatf("write to 0x%03h with strobe %b answered %b, expected SLVERR", offset,
                         strobe, response));
  endtask

  task count_range_keys(int cycles);
    env.start_traffic();
    env.wait_cycles(cycles);
    env.stop_traffic();
  endtask

  virtual task run();
    bit [31:0] values[bit [11:0]];
    bit [31:0] data;
    bit [1:0] response;
    tb_command_t command;
    env.wait_released();
    env.host.random_timing = 0;
    require(build.num_lists < 256, "this build has no out-of-range list to count");

    // NONZERO COUNT
    for (int list = build.num_lists; list < 256; list++) source.filler_lists.push_back(list);
    env.valid_percent = 100;
    env.idle_every = 64;
    count_range_keys(200);
    require(observer.range_count > 100, "few out-of-range keys");
    expect_register(REG_ERROR_COUNT, observer.range_count, "count before the refused writes");

    // OTHER WRITABLE REGISTERS
    offsets = '{REG_GLOBAL_DEFAULT};
    for (int word = 0; word < 8; word++) offsets.push_back(REG_STAGE0 + 12'(4 * word));
    foreach (offsets[i]) begin
      values[offsets[i]] = $urandom | 32'h0000_0001;
      if (offsets[i] == REG_GLOBAL_DEFAULT) values[offsets[i]] &= 32'h0000_FFFF;
      env.write_register(offsets[i], values[offsets[i]], response);
      require(response == 2'b00, $sformatf("write to 0x%03h refused", offsets[i]));
    end
    offsets.push_back(REG_ERROR_COUNT);
    values[REG_ERROR_COUNT] = observer.range_count;

    // EVERY PARTIAL STROBE WITHOUT TRAFFIC
    // The data is the complement of the register, so that any byte taken would show.
    foreach (offsets[i]) begin
      for (int strobe = 0; strobe < 15; strobe++) begin
        refused_write(offsets[i], ~values[offsets[i]], 4'(strobe));
        expect_register(offsets[i], values[offsets[i]], $sformatf(
                        "0x%03h after a write with strobe %b", offsets[i], 4'(strobe)));
      end
    end

    // A LEGAL COMMAND WORD WITH A PARTIAL STROBE
    // Refused, it runs nothing, so CMD_BUSY stays clear and COMMAND keeps its reset value.
    command.read = 1;
    command.target = TABLE_RESULT;
    command.index = 16'($urandom_range(0, build.rule_ids - 1));
    command.data = '0;
    refused_write(REG_COMMAND, command_word(command), 4'($urandom_range(0, 14)));
    expect_register(REG_STATUS, 0, "STATUS after a refused command write");
    expect_register(REG_COMMAND, 0, "COMMAND after a refused command write");

    // ERROR_COUNT UNDER TRAFFIC
    // The count only grows, so it is checked against the keys at quiescence.
    env.host.random_timing = 1;
    env.start_traffic();
    repeat (40) begin
      refused_write(REG_ERROR_COUNT, $urandom, 4'($urandom_range(0, 14)));
      env.read_register(REG_ERROR_COUNT, data, response);
      env.wait_cycles($urandom_range(0, 20));
    end
    env.stop_traffic();
    expect_register(REG_ERROR_COUNT, observer.range_count, "count after refused writes under traffic");
    foreach (offsets[i])
    if (offsets[i] != REG_ERROR_COUNT)
      expect_register(offsets[i], values[offsets[i]], $sformatf("0x%03h at the end", offsets[i]));

    // A LEGAL CLEAR STILL WORKS
    env.write_register(REG_ERROR_COUNT, 32'hFFFF_FFFF, response);
    require(response == 2'b00, "ERROR_COUNT clear refused");
    expect_register(REG_ERROR_COUNT, 0, "count after a full-strobe clear");
    $display("%s: %0d out-of-range keys counted, %0d registers probed with every partial strobe",
             env.test_name, observer.range_count, offsets.size());
  endtask
endclass

function automatic jt_acl_test_base jt_acl_probe_test_create(string name, jt_acl_env env);
  case (name)
    "refused_writes": begin
      jt_acl_refused_writes_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
