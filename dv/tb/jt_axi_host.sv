// AXI4-Lite host model that reaches the register map through the software header.
import "DPI-C" function int jt_reg_offset(input string name);
import "DPI-C" function longint jt_const(input string name);
import "DPI-C" function int jt_header_command(
  input int opcode,
  input int meter
);
import "DPI-C" function int jt_header_rate(
  input int mant,
  input int expo
);
import "DPI-C" function int jt_header_mode(
  input int mode,
  input int flags,
  input int action_green,
  input int action_yellow,
  input int action_red,
  input int length_adjust
);

typedef struct {
  int unsigned mode;
  bit          couple;
  bit          color_aware;
  bit          packet_mode;
  int unsigned action_green;
  int unsigned action_yellow;
  int unsigned action_red;
  int          length_adjust;
  int unsigned cir_mant;
  int unsigned cir_exp;
  int unsigned eir_mant;
  int unsigned eir_exp;
  int unsigned cbs;
  int unsigned ebs;
} jt_host_profile_t;

typedef struct {
  jt_host_profile_t profile;
  bit [59:0]        committed;
  bit [59:0]        excess;
  bit [31:0]        update_time;
} jt_host_snapshot_t;

typedef struct {
  bit [31:0] packets[3];  // green, yellow, red
  bit [39:0] bytes[3];
} jt_host_counts_t;

class jt_axi_host;

  virtual jt_axi_if vif;

  // TIMING OPTIONS
  bit random_timing = 1;
  int unsigned max_delay = 3;
  int unsigned handshake_limit = 2000;  // cycles to wait for a ready or a response
  int unsigned hold_allowance = 2000;  // longest hold run a test drives

  // BUILD
  // The reference build bounds every wait until a test gives the build it runs.
  int unsigned num_meters = 32768;
  int unsigned time_w = 32;
  int unsigned idle_gap = 1024;

  // STATISTICS
  int unsigned errors;
  int unsigned writes;
  int unsigned reads;
  bit last_aborted;  // the last access was cut short by reset
  longint unsigned request_cycle;  // cycle whose closing edge took the last request
  longint unsigned response_cycle;  // cycle in which the last response was raised
  time last_edge = -1;

  // A second host on the same bus must not idle the outputs of the first.
  function new(virtual jt_axi_if vif, bit drive_idle = 1);
    this.vif = vif;
    if (drive_idle) reset_outputs();
  endfunction

  // HEADER LOOKUP
  function int unsigned reg_offset(string name);
    int offset = jt_reg_offset(name);
    if (offset < 0) begin
      $error("jt_axi_host: register %s is not in the header", name);
      errors++;
      return 32'hFFF;
    end
    return offset;
  endfunction

  function int unsigned const_value(string name);
    longint value = jt_const(name);
    if (value < 0 || value > 64'hFFFF_FFFF) begin
      $error("jt_axi_host: constant %s is not in the header", name);
      errors++;
      return 0;
    end
    return int'(value);
  endfunction

  // FIELDS
  function bit [31:0] put_field(bit [31:0] word, int unsigned value, string mask_name,
                                string shift_name);
    int unsigned mask = const_value(mask_name);
    int unsigned shift = const_value(shift_name);
    word &= ~(mask << shift);
    return word | ((value & mask) << shift);
  endfunction

  function int unsigned get_field(bit [31:0] word, string mask_name, string shift_name);
    return (word >> const_value(shift_name)) & const_value(mask_name);
  endfunction

  // CLOCK
  task automatic tick();
    @(posedge vif.clk);
    last_edge = $time;
  endtask

  // Callers that already stand just after a rising edge say so to save a cycle.
  function void mark_edge();
    last_edge = $time;
  endfunction

  task automatic sync();
    if ($time != last_edge) tick();
  endtask

  function int unsigned pick_delay();
    if (!random_timing) return 0;
    return ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, max_delay);
  endfunction

  function void reset_outputs();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  // REQUEST CHANNELS
  typedef enum int {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_AR
  } channel_e;

  function logic channel_ready(channel_e channel);
    case (channel)
      CHANNEL_AW: return vif.awready;
      CHANNEL_W:  return vif.wready;
      default:    return vif.arready;
    endcase
  endfunction

  function void channel_drop(channel_e channel);
    case (channel)
      CHANNEL_AW: vif.awvalid <= 1'b0;
      CHANNEL_W:  vif.wvalid <= 1'b0;
      default:    vif.arvalid <= 1'b0;
    endcase
  endfunction

  // Wait for ready on a request channel. Reset ends the wait with an abort.
  task automatic wait_handshake(channel_e channel);
    int unsigned cycles = 0;
    forever begin
      tick();
      if (vif.rst_n !== 1'b1) begin
        last_aborted = 1;
        break;
      end
      if (channel_ready(channel) === 1'b1) begin
        request_cycle = vif.cycle;
        break;
      end
      if (++cycles >= handshake_limit) begin
        $error("jt_axi_host: no %s handshake in %0d cycles", channel.name(), handshake_limit);
        errors++;
        last_aborted = 1;
        break;
      end
    end
    channel_drop(channel);
  endtask

  // Wait for a response valid and take it after the chosen back-pressure.
  task automatic wait_response(bit is_read, int unsigned delay, int unsigned addr);
    int unsigned shown = 0;
    int unsigned waited = 0;
    forever begin
      tick();
      if (vif.rst_n !== 1'b1) begin
        last_aborted = 1;
        break;
      end
      if ((is_read ? vif.rvalid : vif.bvalid) === 1'b1) begin
        if (shown == 0) response_cycle = vif.cycle;
        if ((is_read ? vif.rready : vif.bready) === 1'b1) break;
        if (++shown >= delay) begin
          if (is_read) vif.rready <= 1'b1;
          else vif.bready <= 1'b1;
        end
      end else if (++waited >= handshake_limit) begin
        $error("jt_axi_host: no %s response at 0x%03h in %0d cycles", is_read ? "read" : "write",
               addr, handshake_limit);
        errors++;
        last_aborted = 1;
        break;
      end
    end
  endtask

  // WRITE
  // Timing picks AW and W together, AW first or W first, then holds BREADY off.
  task automatic write(int unsigned addr, bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hf);
    int unsigned order = random_timing ? $urandom_range(0, 2) : 0;
    int unsigned aw_delay = (order == 2) ? 1 + pick_delay() : 0;
    int unsigned w_delay = (order == 1) ? 1 + pick_delay() : 0;
    int unsigned b_delay = pick_delay();
    bit early_ready = random_timing && b_delay == 0 && $urandom_range(0, 1) == 1;

    resp = 2'b11;
    last_aborted = 0;
    sync();
    if (vif.rst_n !== 1'b1) begin
      last_aborted = 1;
      return;
    end
    if (early_ready) vif.bready <= 1'b1;
    fork
      begin
        repeat (aw_delay) tick();
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr[11:0];
        vif.awprot  <= 3'($urandom);
        wait_handshake(CHANNEL_AW);
      end
      begin
        repeat (w_delay) tick();
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        wait_handshake(CHANNEL_W);
      end
    join

    if (!last_aborted) wait_response(0, b_delay, addr);
    vif.bready <= 1'b0;
    if (last_aborted) return;
    resp = vif.bresp;
    writes++;
  endtask

  // READ
  task automatic read(int unsigned addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned r_delay = pick_delay();
    bit early_ready = random_timing && r_delay == 0 && $urandom_range(0, 1) == 1;

    data = 'x;
    resp = 2'b11;
    last_aborted = 0;
    sync();
    if (vif.rst_n !== 1'b1) begin
      last_aborted = 1;
      return;
    end
    if (early_ready) vif.rready <= 1'b1;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr[11:0];
    vif.arprot  <= 3'($urandom);
    wait_handshake(CHANNEL_AR);

    if (!last_aborted) wait_response(1, r_delay, addr);
    vif.rready <= 1'b0;
    if (last_aborted) return;
    data = vif.rdata;
    resp = vif.rresp;
    reads++;
  endtask

  // NAMED ACCESS
  task automatic write_reg(string name, bit [31:0] data, output bit [1:0] resp);
    write(reg_offset(name), data, resp);
  endtask

  task automatic read_reg(string name, output bit [31:0] data, output bit [1:0] resp);
    read(reg_offset(name), data, resp);
  endtask

  // Read a register that must answer OKAY.
  task automatic peek(string name, output bit [31:0] data);
    bit [1:0] resp;
    read(reg_offset(name), data, resp);
    if (resp !== 2'b00) begin
      $error("jt_axi_host: read of %s answered %0d", name, resp);
      errors++;
    end
  endtask

  // Write a register that must answer OKAY.
  task automatic poke(string name, bit [31:0] data);
    bit [1:0] resp;
    write(reg_offset(name), data, resp);
    if (resp !== 2'b00) begin
      $error("jt_axi_host: write of 0x%08h to %s answered %0d", data, name, resp);
      errors++;
    end
  endtask

  // COMMANDS
  function bit [31:0] command_word(int opcode, int meter);
    bit [31:0] word = 0;
    word = put_field(word, meter, "JT_COMMAND_METER_MASK", "JT_COMMAND_METER_SHIFT");
    word = put_field(word, opcode, "JT_COMMAND_OPCODE_MASK", "JT_COMMAND_OPCODE_SHIFT");
    return word;
  endfunction

  task automatic command(int opcode, int meter, output bit [1:0] resp);
    write(reg_offset("COMMAND"), command_word(opcode, meter), resp);
  endtask

  // A command waits for at most two idle slots per op and a commit takes two ops. Those four
  // waits of G unheld cycles stretch tenfold at the 90% hold limit, and a test may add one hold
  // run on top.
  function longint unsigned command_cycle_limit();
    return 40 * idle_gap + 100 + hold_allowance;
  endfunction

  // Init drains the 14 stages, then writes one word per clock whatever the hold does.
  function longint unsigned init_cycle_limit();
    return num_meters + 140 + 100 + hold_allowance;
  endfunction

  task automatic wait_status_clear(int unsigned bit_mask, longint unsigned cycle_limit,
                                   string what);
    bit [31:0] status;
    bit [1:0] resp;
    longint unsigned start = vif.cycle;
    int unsigned polls = 0;
    forever begin
      read(reg_offset("STATUS"), status, resp);
      polls++;
      if (last_aborted) begin
        $error("jt_axi_host: %s poll cut short by reset", what);
        errors++;
        return;
      end
      if (resp !== 2'b00) begin
        $error("jt_axi_host: STATUS read answered %0d", resp);
        errors++;
      end
      if ((status & bit_mask) == 0) return;
      if (vif.cycle - start >= cycle_limit) begin
        $error("jt_axi_host: %s still set after %0d polls in %0d cycles", what, polls,
               vif.cycle - start);
        errors++;
        return;
      end
    end
  endtask

  task automatic wait_command_done();
    wait_status_clear(const_value("JT_STATUS_CMD_BUSY"), command_cycle_limit(), "CMD_BUSY");
  endtask

  task automatic wait_init_done();
    wait_status_clear(const_value("JT_STATUS_INIT_BUSY"), init_cycle_limit(), "INIT_BUSY");
  endtask

  // Issue a command that must be accepted and wait for it.
  task automatic run_command(int opcode, int meter);
    bit [1:0] resp;
    command(opcode, meter, resp);
    if (resp !== 2'b00) begin
      $error("jt_axi_host: command %0d to meter %0d answered %0d", opcode, meter, resp);
      errors++;
      return;
    end
    wait_command_done();
  endtask

  // PROFILE ENCODING
  function bit [31:0] mode_word(jt_host_profile_t profile);
    bit [31:0] word = 0;
    word = put_field(word, profile.mode, "JT_MODE_MODE_MASK", "JT_MODE_MODE_SHIFT");
    if (profile.couple) word |= const_value("JT_MODE_COUPLE");
    if (profile.color_aware) word |= const_value("JT_MODE_COLOR_AWARE");
    if (profile.packet_mode) word |= const_value("JT_MODE_PACKET_MODE");
    word =
        put_field(word, profile.action_green, "JT_MODE_ACTION_MASK", "JT_MODE_ACTION_GREEN_SHIFT");
    word = put_field(word, profile.action_yellow, "JT_MODE_ACTION_MASK",
                     "JT_MODE_ACTION_YELLOW_SHIFT");
    word = put_field(word, profile.action_red, "JT_MODE_ACTION_MASK", "JT_MODE_ACTION_RED_SHIFT");
    word = put_field(word, profile.length_adjust, "JT_MODE_LENGTH_ADJUST_MASK",
                     "JT_MODE_LENGTH_ADJUST_SHIFT");
    return word;
  endfunction

  function bit [31:0] rate_word(int unsigned mant, int unsigned exponent);
    bit [31:0] word = 0;
    word = put_field(word, mant, "JT_RATE_MANT_MASK", "JT_RATE_MANT_SHIFT");
    word = put_field(word, exponent, "JT_RATE_EXP_MASK", "JT_RATE_EXP_SHIFT");
    return word;
  endfunction

  function jt_host_profile_t decode_profile(bit [31:0] mode, bit [31:0] cir, bit [31:0] eir,
                                            bit [31:0] cbs, bit [31:0] ebs);
    jt_host_profile_t profile;
    int unsigned adjust;
    profile.mode = get_field(mode, "JT_MODE_MODE_MASK", "JT_MODE_MODE_SHIFT");
    profile.couple = (mode & const_value("JT_MODE_COUPLE")) != 0;
    profile.color_aware = (mode & const_value("JT_MODE_COLOR_AWARE")) != 0;
    profile.packet_mode = (mode & const_value("JT_MODE_PACKET_MODE")) != 0;
    profile.action_green = get_field(mode, "JT_MODE_ACTION_MASK", "JT_MODE_ACTION_GREEN_SHIFT");
    profile.action_yellow = get_field(mode, "JT_MODE_ACTION_MASK", "JT_MODE_ACTION_YELLOW_SHIFT");
    profile.action_red = get_field(mode, "JT_MODE_ACTION_MASK", "JT_MODE_ACTION_RED_SHIFT");
    adjust = get_field(mode, "JT_MODE_LENGTH_ADJUST_MASK", "JT_MODE_LENGTH_ADJUST_SHIFT");
    profile.length_adjust = (adjust >= 32) ? int'(adjust) - 64 : int'(adjust);
    profile.cir_mant = get_field(cir, "JT_RATE_MANT_MASK", "JT_RATE_MANT_SHIFT");
    profile.cir_exp = get_field(cir, "JT_RATE_EXP_MASK", "JT_RATE_EXP_SHIFT");
    profile.eir_mant = get_field(eir, "JT_RATE_MANT_MASK", "JT_RATE_MANT_SHIFT");
    profile.eir_exp = get_field(eir, "JT_RATE_EXP_MASK", "JT_RATE_EXP_SHIFT");
    profile.cbs = cbs & const_value("JT_BURST_MASK");
    profile.ebs = ebs & const_value("JT_BURST_MASK");
    return profile;
  endfunction

  // Write the five staged profile registers. Every write must be accepted.
  task automatic stage_profile(jt_host_profile_t profile);
    poke("PROFILE_MODE", mode_word(profile));
    poke("PROFILE_CIR", rate_word(profile.cir_mant, profile.cir_exp));
    poke("PROFILE_EIR", rate_word(profile.eir_mant, profile.eir_exp));
    poke("PROFILE_CBS", profile.cbs);
    poke("PROFILE_EBS", profile.ebs);
  endtask

  // READBACK
  task automatic read_snapshot(output jt_host_snapshot_t snapshot);
    bit [31:0] mode, cir, eir, cbs, ebs, committed_lo, committed_hi, excess_lo, excess_hi;
    peek("SNAP_MODE", mode);
    peek("SNAP_CIR", cir);
    peek("SNAP_EIR", eir);
    peek("SNAP_CBS", cbs);
    peek("SNAP_EBS", ebs);
    peek("SNAP_COMMITTED_LO", committed_lo);
    peek("SNAP_COMMITTED_HI", committed_hi);
    peek("SNAP_EXCESS_LO", excess_lo);
    peek("SNAP_EXCESS_HI", excess_hi);
    peek("SNAP_TIME", snapshot.update_time);
    snapshot.profile = decode_profile(mode, cir, eir, cbs, ebs);
    snapshot.committed = {committed_hi[27:0], committed_lo};
    snapshot.excess = {excess_hi[27:0], excess_lo};
    if (committed_hi[31:28] != 0 || excess_hi[31:28] != 0) begin
      $error("jt_axi_host: reserved bucket bits set (0x%08h, 0x%08h)", committed_hi, excess_hi);
      errors++;
    end
  endtask

  task automatic read_counts(output jt_host_counts_t counts);
    string colors[3] = '{"GREEN", "YELLOW", "RED"};
    bit [31:0] packets, bytes_lo, bytes_hi;
    foreach (colors[i]) begin
      peek({"COUNT_", colors[i], "_PACKETS"}, packets);
      peek({"COUNT_", colors[i], "_BYTES_LO"}, bytes_lo);
      peek({"COUNT_", colors[i], "_BYTES_HI"}, bytes_hi);
      counts.packets[i] = packets;
      counts.bytes[i]   = {bytes_hi[7:0], bytes_lo};
      if (bytes_hi[31:8] != 0) begin
        $error("jt_axi_host: reserved bits of COUNT_%s_BYTES_HI set (0x%08h)", colors[i], bytes_hi);
        errors++;
      end
    end
  endtask

  // Snapshot one meter and read it back.
  task automatic snapshot_meter(int meter, output jt_host_snapshot_t snapshot);
    run_command(const_value("JT_CMD_SNAPSHOT"), meter);
    read_snapshot(snapshot);
  endtask

  // Counter read of one meter, with or without the clear.
  task automatic count_meter(int meter, bit clear, output jt_host_counts_t counts);
    run_command(const_value(clear ? "JT_CMD_COUNT_READ_CLEAR" : "JT_CMD_COUNT_READ"), meter);
    read_counts(counts);
  endtask

endclass
