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
  jt_axi_regs regs;  // null on a host that must not check the register map

  // TIMING OPTIONS
  // Fixed timing offers AW and W together as soon as an access is called and raises BREADY or
  // RREADY in the cycle after the response rises, so tests that count cycles see the same
  // timing on every run. Random timing offers the channels apart, stalls the ready signals and
  // issues companion accesses beside the caller's.
  bit random_timing = 1;
  int unsigned max_delay = 3;
  int unsigned ready_stall_max = 12;  // longest BREADY or RREADY low stretch
  int unsigned companion_percent = 30;  // caller accesses that get a companion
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
  int unsigned companions;
  int unsigned second_writes;  // AW offered while an earlier write had no response
  int unsigned reads_beside_writes;  // AR offered while a write had no response
  int unsigned writes_beside_reads;  // AW offered while a read had no response
  int unsigned second_reads;  // AR offered while an earlier read had no response
  int unsigned same_cycle_offers;  // cycles where AR and AW are raised together
  int unsigned data_first;  // writes whose W handshake came before their AW handshake
  int unsigned ready_stalls;  // responses that waited on a low ready
  bit last_aborted;  // the last access was cut short by reset
  longint unsigned request_cycle;  // cycle whose closing edge took the last request
  longint unsigned response_cycle;  // cycle in which the last response was raised
  time last_edge = -1;

  // ENGINE
  mailbox #(jt_axi_access) write_address_box;
  mailbox #(jt_axi_access) write_data_box;
  mailbox #(jt_axi_access) read_address_box;
  jt_axi_access write_order[$];  // writes in AW order until their response is taken
  jt_axi_access read_order[$];
  jt_axi_access open_accesses[$];
  int unsigned generation;
  bit running;
  bit write_response_open;  // BVALID shown and not yet taken
  bit read_response_open;
  int unsigned write_ready_stall;
  int unsigned read_ready_stall;
  bit last_awvalid;
  bit last_arvalid;

  // Only one host may drive a bus. A second one built without idling the outputs is left
  // without a register model.
  function new(virtual jt_axi_if vif, bit drive_idle = 1);
    this.vif = vif;
    write_address_box = new();
    write_data_box = new();
    read_address_box = new();
    if (drive_idle) begin
      reset_outputs();
      regs = new();
    end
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
    if ($urandom_range(0, 9) == 0) return $urandom_range(max_delay + 1, 3 * max_delay + 2);
    return ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, max_delay);
  endfunction

  function int unsigned pick_stall();
    case ($urandom_range(0, 9))
      0, 1, 2, 3: return 0;
      4, 5, 6, 7: return $urandom_range(1, 3);
      8: return $urandom_range(4, ready_stall_max);
      default: return $urandom_range(ready_stall_max, 3 * ready_stall_max);
    endcase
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

  function bit current(jt_axi_access access);
    return vif.rst_n === 1'b1 && !access.aborted && access.generation == generation;
  endfunction

  function bit write_unanswered(jt_axi_access limit);
    foreach (write_order[position]) begin
      if (write_order[position] == limit) return 0;
      if (!write_order[position].answered) return 1;
    end
    return 0;
  endfunction

  function bit read_unanswered(jt_axi_access limit);
    foreach (read_order[position]) begin
      if (read_order[position] == limit) return 0;
      if (!read_order[position].answered) return 1;
    end
    return 0;
  endfunction

  task automatic wait_gap(int unsigned cycles, jt_axi_access access);
    repeat (cycles) begin
      if (!current(access)) return;
      @(posedge vif.clk);
    end
  endtask

  // Offer one request until ready. Reset or an abort ends the offer.
  task automatic offer(channel_e channel, jt_axi_access access);
    int unsigned gap = (channel == CHANNEL_W) ? access.data_gap : access.address_gap;
    wait_gap(gap, access);
    if (!current(access)) return;
    case (channel)
      CHANNEL_AW: begin
        if (write_unanswered(access)) second_writes++;
        if (read_unanswered(null)) writes_beside_reads++;
        vif.awvalid <= 1'b1;
        vif.awaddr  <= access.addr;
        vif.awprot  <= 3'($urandom);
      end
      CHANNEL_W: begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= access.data;
        vif.wstrb  <= access.strb;
      end
      default: begin
        if (read_unanswered(access)) second_reads++;
        if (write_unanswered(null)) reads_beside_writes++;
        vif.arvalid <= 1'b1;
        vif.araddr  <= access.addr;
        vif.arprot  <= 3'($urandom);
      end
    endcase
    forever begin
      @(posedge vif.clk);
      if (!current(access)) break;
      if (channel_ready(channel) === 1'b1) begin
        if (channel == CHANNEL_W) begin
          access.data_cycle = vif.cycle;
          access.data_taken = 1;
        end else begin
          access.address_cycle = vif.cycle;
          access.address_taken = 1;
        end
        break;
      end
    end
    channel_drop(channel);
  endtask

  task automatic drive_channel(channel_e channel);
    forever begin
      jt_axi_access access;
      case (channel)
        CHANNEL_AW: write_address_box.get(access);
        CHANNEL_W:  write_data_box.get(access);
        default:    read_address_box.get(access);
      endcase
      offer(channel, access);
    end
  endtask

  // RESPONSES
  function void finish(jt_axi_access access);
    access.done = 1;
    foreach (open_accesses[position]) begin
      if (open_accesses[position] == access) begin
        open_accesses.delete(position);
        break;
      end
    end
  endfunction

  function void flush();
    jt_axi_access access;
    generation++;
    foreach (open_accesses[position]) begin
      open_accesses[position].aborted = 1;
      open_accesses[position].done = 1;
    end
    open_accesses.delete();
    write_order.delete();
    read_order.delete();
    while (write_address_box.try_get(access));
    while (write_data_box.try_get(access));
    while (read_address_box.try_get(access));
    write_response_open = 0;
    read_response_open = 0;
  endfunction

  function void fail(string message);
    $error("jt_axi_host: %s", message);
    errors++;
  endfunction

  // A write response belongs to the oldest write without one, and its effect is checked in the
  // cycle it rises.
  function void take_write_response();
    if (vif.bvalid !== 1'b1) return;
    if (!write_response_open) begin
      write_response_open = 1;
      if (vif.bready !== 1'b1) ready_stalls++;
      if (write_order.size() == 0) fail($sformatf("write response in cycle %0d without a write", vif.cycle));
      else begin
        jt_axi_access access = write_order[0];
        if (!access.address_taken || !access.data_taken)
          fail($sformatf("write response in cycle %0d before the AW and W handshakes of the %s",
                         vif.cycle, access.describe()));
        if (access.data_cycle < access.address_cycle) data_first++;
        access.response_cycle = vif.cycle;
        access.resp = vif.bresp;
        access.answered = 1;
        if (regs != null) regs.write_response(access);
      end
    end
    if (vif.bready === 1'b1) begin
      write_response_open = 0;
      if (write_order.size() != 0) finish(write_order.pop_front());
      if (random_timing) write_ready_stall = pick_stall();
    end
  endfunction

  function void take_read_response();
    if (vif.rvalid !== 1'b1) return;
    if (!read_response_open) begin
      read_response_open = 1;
      if (vif.rready !== 1'b1) ready_stalls++;
      if (read_order.size() == 0) fail($sformatf("read response in cycle %0d without a read", vif.cycle));
      else begin
        jt_axi_access access = read_order[0];
        if (!access.address_taken)
          fail($sformatf("read response in cycle %0d before the AR handshake of the %s",
                         vif.cycle, access.describe()));
        access.response_cycle = vif.cycle;
        access.resp = vif.rresp;
        access.data = vif.rdata;
        access.answered = 1;
        if (regs != null) regs.read_response(access);
      end
    end
    if (vif.rready === 1'b1) begin
      read_response_open = 0;
      if (read_order.size() != 0) finish(read_order.pop_front());
      if (random_timing) read_ready_stall = pick_stall();
    end
  endfunction

  // Ready for the next cycle. Random timing holds ready low for stretches, also before a
  // response arrives, and fixed timing raises it in the cycle after the response.
  function void drive_ready();
    if (random_timing) begin
      if (write_ready_stall > 0) write_ready_stall--;
      else if (!write_response_open && $urandom_range(0, 15) == 0) write_ready_stall = pick_stall();
      if (read_ready_stall > 0) read_ready_stall--;
      else if (!read_response_open && $urandom_range(0, 15) == 0) read_ready_stall = pick_stall();
      vif.bready <= (write_ready_stall == 0);
      vif.rready <= (read_ready_stall == 0);
    end else begin
      vif.bready <= write_response_open;
      vif.rready <= read_response_open;
    end
  endfunction

  task automatic watch();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        flush();
        if (regs != null) regs.reset();
        vif.bready <= 1'b0;
        vif.rready <= 1'b0;
        last_awvalid = 0;
        last_arvalid = 0;
        continue;
      end
      if (regs != null) begin
        regs.num_meters = num_meters;
        regs.time_w = time_w;
        regs.idle_gap = idle_gap;
        if (regs.in_reset) regs.released(vif.released ? vif.release_cycle : vif.cycle);
      end

      // Rising AWVALID and ARVALID in one cycle
      if (vif.awvalid === 1'b1 && vif.arvalid === 1'b1 && !last_awvalid && !last_arvalid)
        same_cycle_offers++;
      last_awvalid = vif.awvalid === 1'b1;
      last_arvalid = vif.arvalid === 1'b1;

      take_write_response();
      take_read_response();
      drive_ready();

      foreach (open_accesses[position]) begin
        if (++open_accesses[position].age > handshake_limit) begin
          fail($sformatf("%s had no response in %0d cycles", open_accesses[position].describe(),
                         handshake_limit));
          flush();
          break;
        end
      end
    end
  endtask

  task automatic start_engine();
    if (running) return;
    running = 1;
    fork
      drive_channel(CHANNEL_AW);
      drive_channel(CHANNEL_W);
      drive_channel(CHANNEL_AR);
      watch();
    join_none
  endtask

  // ISSUE
  // Accesses leave each channel in the order they are issued. The caller stands just after an
  // edge, so a gap of zero offers the request in the current cycle.
  task automatic issue(jt_axi_access access);
    start_engine();
    access.generation = generation;
    if (vif.rst_n !== 1'b1) begin
      access.aborted = 1;
      access.done = 1;
      return;
    end
    open_accesses.push_back(access);
    if (access.is_read) begin
      read_order.push_back(access);
      read_address_box.put(access);
    end else begin
      write_order.push_back(access);
      write_address_box.put(access);
      write_data_box.put(access);
    end
  endtask

  function jt_axi_access make_write(int unsigned addr, bit [31:0] data, bit [3:0] strb);
    jt_axi_access access = new();
    int unsigned order = random_timing ? $urandom_range(0, 2) : 0;
    access.is_read = 0;
    access.addr = addr[11:0];
    access.data = data;
    access.strb = strb;
    access.address_gap = pick_delay();
    access.data_gap = access.address_gap;
    if (order == 1) access.data_gap += 1 + pick_delay();
    if (order == 2) access.address_gap += 1 + pick_delay();
    return access;
  endfunction

  function jt_axi_access make_read(int unsigned addr);
    jt_axi_access access = new();
    access.is_read = 1;
    access.addr = addr[11:0];
    access.address_gap = pick_delay();
    return access;
  endfunction

  // Start an access and return at once. wait_access() waits for its response.
  task automatic start_write(int unsigned addr, bit [31:0] data, output jt_axi_access access,
                             input bit [3:0] strb = 4'hf);
    sync();
    access = make_write(addr, data, strb);
    issue(access);
  endtask

  task automatic start_read(int unsigned addr, output jt_axi_access access);
    sync();
    access = make_read(addr);
    issue(access);
  endtask

  task automatic wait_access(jt_axi_access access);
    wait (access.done);
    last_edge = $time;
  endtask

  // Fixed timing starts from a quiet bus, so that its cycle counts hold.
  task automatic wait_quiet();
    while (open_accesses.size() != 0) tick();
  endtask

  // COMPANIONS
  // A read beside a write, a refused write beside a read, or a second access of the same kind.
  // A companion write is always one the register rules refuse, so it changes nothing.
  function int unsigned random_offset(bit mapped_only);
    int unsigned offset;
    if (!mapped_only && $urandom_range(0, 4) == 0) begin
      do offset = $urandom_range(0, 'hFFF); while (jt_axi_regs::mapped(offset));
      return offset;
    end
    do offset = 4 * $urandom_range(0, 'hE0 / 4); while (!jt_axi_regs::mapped(offset));
    return offset;
  endfunction

  function jt_axi_access make_companion(bit caller_reads, int unsigned caller_gap);
    jt_axi_access access;
    bit as_read = caller_reads ? $urandom_range(0, 1) : ($urandom_range(0, 9) < 7);
    if (as_read) access = make_read(random_offset(0));
    else begin
      int unsigned offset = random_offset(0);
      bit [3:0] strb = 4'hF;
      if (jt_axi_regs::writable(offset)) do strb = 4'($urandom); while (strb == 4'hF);
      access = make_write(offset, $urandom, strb);
    end
    if ($urandom_range(0, 1) == 0) begin
      access.address_gap = caller_gap;
      if (!as_read) access.data_gap = caller_gap;
    end
    access.companion = 1;
    companions++;
    return access;
  endfunction

  task automatic run_access(jt_axi_access access);
    jt_axi_access companion;
    bit companion_first = 0;
    if (!random_timing) wait_quiet();
    if (random_timing && $urandom_range(0, 99) < companion_percent) begin
      companion = make_companion(access.is_read, access.address_gap);
      companion_first = $urandom_range(0, 1);
    end
    if (companion != null && companion_first) issue(companion);
    issue(access);
    if (companion != null && !companion_first) issue(companion);
    wait_access(access);
    last_aborted = access.aborted;
    if (access.aborted) return;
    request_cycle  = access.request_cycle();
    response_cycle = access.response_cycle;
  endtask

  // WRITE
  task automatic write(int unsigned addr, bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hf);
    jt_axi_access access;
    resp = 2'b11;
    last_aborted = 0;
    sync();
    if (vif.rst_n !== 1'b1) begin
      last_aborted = 1;
      return;
    end
    access = make_write(addr, data, strb);
    run_access(access);
    if (last_aborted) return;
    resp = access.resp;
    writes++;
  endtask

  // READ
  task automatic read(int unsigned addr, output bit [31:0] data, output bit [1:0] resp);
    jt_axi_access access;
    data = 'x;
    resp = 2'b11;
    last_aborted = 0;
    sync();
    if (vif.rst_n !== 1'b1) begin
      last_aborted = 1;
      return;
    end
    access = make_read(addr);
    run_access(access);
    if (last_aborted) return;
    data = access.data;
    resp = access.resp;
    reads++;
  endtask

  function void report(string name);
    $display("%s: host %0d writes, %0d reads, %0d companions, %0d second writes, %0d second reads",
             name, writes, reads, companions, second_writes, second_reads);
    $display("%s: host %0d reads beside writes, %0d writes beside reads, %0d same-cycle offers",
             name, reads_beside_writes, writes_beside_reads, same_cycle_offers);
    $display("%s: host %0d writes with W first, %0d responses waited on ready", name, data_first,
             ready_stalls);
    if (regs != null) regs.report(name);
  endfunction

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
