// Register model of the host port, checking every response against the register rules.

// One AXI4-Lite access as the host issues and sees it.
class jt_axi_access;
  bit                     is_read;
  bit              [11:0] addr;
  bit              [31:0] data;  // write data, or read data once answered
  bit              [ 3:0] strb = 4'hF;
  bit              [ 1:0] resp = 2'b11;
  bit                     companion;  // issued by the host beside a caller's access
  int unsigned            generation;  // reset count at issue

  // TIMING
  int unsigned            address_gap;  // cycles before AW or AR is offered
  int unsigned            data_gap;  // cycles before W is offered
  longint unsigned        address_cycle;  // handshake cycles
  longint unsigned        data_cycle;
  bit                     address_taken;
  bit                     data_taken;
  longint unsigned        response_cycle;  // first cycle of its BVALID or RVALID
  bit                     answered;
  int unsigned            age;  // cycles since issue

  bit                     done;
  bit                     aborted;

  function longint unsigned request_cycle();
    if (is_read || address_cycle > data_cycle) return address_cycle;
    return data_cycle;
  endfunction

  function string describe();
    if (is_read) return $sformatf("read of 0x%03h", addr);
    return $sformatf("write of 0x%08h strb %b to 0x%03h", data, strb, addr);
  endfunction
endclass

// Busy flag as far as STATUS reads have shown it since it was last set.
class jt_axi_busy;
  longint unsigned start;  // cycle the flag was set
  longint unsigned seen_set;  // latest sampled cycle that read it set
  longint unsigned seen_clear;  // earliest sampled cycle that read it clear
  longint unsigned min_length;  // cycles it stays set at least
  bit              has_set;

  function void begin_busy(longint unsigned cycle, longint unsigned length);
    start = cycle;
    min_length = length;
    has_set = 0;
    seen_set = 0;
    seen_clear = 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  function void begin_clear(longint unsigned cycle);
    begin_busy(cycle, 0);
    seen_clear = cycle;
  endfunction

  // 1 set, 0 clear, -1 not known, in the given cycle
  function int state(longint unsigned cycle);
    if (cycle < start) return -1;
    if (cycle >= seen_clear) return 0;
    if (has_set && cycle <= seen_set) return 1;
    if (cycle < start + min_length) return 1;
    return -1;
  endfunction

  // Returns a message when the sample contradicts what is known.
  function string sample(longint unsigned cycle, bit value);
    if (cycle < start) return "";
    if (value) begin
      if (cycle >= seen_clear) return "set again without a new start";
      if (!has_set || cycle > seen_set) seen_set = cycle;
      has_set = 1;
    end else begin
      if (cycle < start + min_length) return "clear too early";
      if (has_set && cycle <= seen_set) return "clear before a later set";
      if (cycle < seen_clear) seen_clear = cycle;
    end
    return "";
  endfunction
endclass

class jt_axi_regs;
  // BUILD
  int unsigned num_meters = 32768;
  int unsigned time_w = 32;
  int unsigned idle_gap = 1024;

  int unsigned errors;
  bit trace;
  int unsigned checked_writes;
  int unsigned checked_reads;
  int unsigned exact_reads;  // reads whose data was predicted

  // SHADOW
  // Host-owned registers hold a history of (cycle, value), a write taking effect in the first
  // cycle of its response.
  longint unsigned history_cycle[int unsigned][$];
  bit [31:0] history_value[int unsigned][$];
  longint unsigned time_origin_cycle;  // release of reset
  jt_axi_busy init_busy;
  jt_axi_busy command_busy;
  bit in_reset;

  function new();
    init_busy = new();
    command_busy = new();
    reset();
    trace = $test$plusargs("HOST_TRACE");
  endfunction

  // REGISTER MAP
  localparam int unsigned ID = 'h000;
  localparam int unsigned BUILD = 'h004;
  localparam int unsigned CONTROL = 'h008;
  localparam int unsigned STATUS = 'h00C;
  localparam int unsigned METER_LIMIT = 'h010;
  localparam int unsigned SWEEP_INTERVAL = 'h014;
  localparam int unsigned TIME = 'h018;
  localparam int unsigned ERROR_COUNT = 'h01C;
  localparam int unsigned COMMAND = 'h020;
  localparam int unsigned COMMAND_TIME = 'h024;
  localparam int unsigned PROFILE_MODE = 'h040;
  localparam int unsigned PROFILE_CIR = 'h044;
  localparam int unsigned PROFILE_EIR = 'h048;
  localparam int unsigned PROFILE_CBS = 'h04C;
  localparam int unsigned PROFILE_EBS = 'h050;
  localparam int unsigned SNAP_FIRST = 'h080;
  localparam int unsigned SNAP_LAST = 'h0A4;
  localparam int unsigned COUNT_FIRST = 'h0C0;
  localparam int unsigned COUNT_LAST = 'h0E0;

  static function bit mapped(int unsigned offset);
    if (offset % 4 != 0) return 0;
    if (offset <= COMMAND_TIME) return 1;
    if (offset >= PROFILE_MODE && offset <= PROFILE_EBS) return 1;
    if (offset >= SNAP_FIRST && offset <= SNAP_LAST) return 1;
    return offset >= COUNT_FIRST && offset <= COUNT_LAST;
  endfunction

  static function bit writable(int unsigned offset);
    if (!mapped(offset)) return 0;
    if (offset >= CONTROL && offset <= COMMAND) return 1;
    return offset >= PROFILE_MODE && offset <= PROFILE_EBS;
  endfunction

  // Registers whose value only host writes change
  static function bit host_owned(int unsigned offset);
    return offset inside {CONTROL, METER_LIMIT, SWEEP_INTERVAL, COMMAND} ||
        (offset >= PROFILE_MODE && offset <= PROFILE_EBS);
  endfunction

  function bit [31:0] time_mask();
    return (time_w >= 32) ? 32'hFFFF_FFFF : (32'h1 << time_w) - 1;
  endfunction

  function int unsigned interval_max();
    return (1 << (time_w - 3)) / num_meters - 2 * idle_gap;
  endfunction

  function bit [31:0] reset_value(int unsigned offset);
    case (offset)
      ID: return 32'h4A54434D;
      BUILD: return (32'(idle_gap) << 16) | (32'(time_w) << 8) | 32'($clog2(num_meters));
      METER_LIMIT: return num_meters;
      SWEEP_INTERVAL: return interval_max();
      default: return 0;
    endcase
  endfunction

  // RESET
  // Called for every cycle the host sees reset, so the history starts again at the release.
  function void reset();
    history_cycle.delete();
    history_value.delete();
    init_busy.begin_busy(0, 0);
    command_busy.begin_clear(0);
    in_reset = 1;
  endfunction

  // The first cycle after reset is known once the host port has seen it.
  function void released(longint unsigned release_cycle);
    if (!in_reset) return;
    in_reset = 0;
    time_origin_cycle = release_cycle;
    init_busy.begin_busy(release_cycle, longint'(num_meters) - 2);
    command_busy.begin_clear(release_cycle);
  endfunction

  function bit [31:0] value_at(int unsigned offset, longint unsigned cycle);
    bit [31:0] value = reset_value(offset);
    if (!history_cycle.exists(offset)) return value;
    for (int position = 0; position < history_cycle[offset].size(); position++)
      if (history_cycle[offset][position] <= cycle) value = history_value[offset][position];
    return value;
  endfunction

  function void record(int unsigned offset, longint unsigned cycle, bit [31:0] value);
    history_cycle[offset].push_back(cycle);
    history_value[offset].push_back(value);
  endfunction

  // The time base runs from the release of reset or from the last load before the cycle.
  function bit [31:0] time_at(longint unsigned cycle);
    longint unsigned origin_cycle = time_origin_cycle;
    bit [31:0] origin_value = 0;
    if (history_cycle.exists(TIME)) begin
      for (int position = 0; position < history_cycle[TIME].size(); position++) begin
        if (history_cycle[TIME][position] <= cycle) begin
          origin_cycle = history_cycle[TIME][position];
          origin_value = history_value[TIME][position];
        end
      end
    end
    return (origin_value + 32'(cycle - origin_cycle)) & time_mask();
  endfunction

  function void fail(jt_axi_access access, string message);
    errors++;
    $error("jt_axi_regs: %s answered %s in cycle %0d: %s", access.describe(),
           (access.resp == 2'b00) ? "OKAY" : (access.resp == 2'b10) ? "SLVERR" : "?",
           access.response_cycle, message);
  endfunction

  // WRITE RULES
  // Returns 1 where the write must be accepted, 0 where it must be refused, -1 where the busy
  // flags it depends on are not known.
  function int write_outcome(jt_axi_access access, longint unsigned decided);
    bit [31:0] data = access.data;
    if (access.strb != 4'hF || !writable(access.addr)) return 0;
    case (access.addr)
      CONTROL: begin
        if (!data[0]) return 1;
        case (init_busy.state(decided))
          1: return 0;
          0: return 1;
          default: return -1;
        endcase
      end
      TIME: begin
        if (value_at(CONTROL, decided) & 1) return 0;
        return (data & ~time_mask()) == 0;
      end
      METER_LIMIT: return data <= num_meters;
      SWEEP_INTERVAL: return data != 0 && data <= interval_max();
      COMMAND: begin
        int unsigned opcode = data[19:16];
        int unsigned meter = data[15:0];
        int busy_init = init_busy.state(decided);
        int busy_command = command_busy.state(decided);
        if (opcode < 1 || opcode > 6) return 0;
        if (opcode != 6 && meter >= num_meters) return 0;
        if (opcode == 6 && (value_at(CONTROL, decided) & 1)) return 0;
        if (busy_init == 1 || busy_command == 1) return 0;
        if (busy_init == 0 && busy_command == 0) return 1;
        return -1;
      end
      PROFILE_MODE: begin
        if ((data & 32'hFFC0_C0E0) != 0) return 0;
        if (data[1:0] == 3 || data[9:8] == 3 || data[11:10] == 3 || data[13:12] == 3) return 0;
        return 1;
      end
      PROFILE_CIR, PROFILE_EIR: return (data & 32'hE0FC_0000) == 0;
      PROFILE_CBS, PROFILE_EBS: return data <= 32'h00FF_FFFF;
      default: return 1;  // STATUS and ERROR_COUNT take any data
    endcase
  endfunction

  // The slave decides at the edge that raises the response, from the cycle before it.
  function void write_response(jt_axi_access access);
    longint unsigned effect = access.response_cycle;
    longint unsigned decided = effect - 1;
    int outcome = write_outcome(access, decided);
    bit accepted = access.resp == 2'b00;
    checked_writes++;
    if (trace) $display("jt_axi_regs: cycle %0d %s answered %0d", effect, access.describe(), access.resp);
    if (access.resp != 2'b00 && access.resp != 2'b10) fail(access, "illegal response");
    if (outcome == 1 && !accepted) fail(access, "refused, the register rules accept it");
    if (outcome == 0 && accepted) fail(access, "accepted, the register rules refuse it");
    if (!accepted) return;

    // Effects of an accepted write
    case (access.addr)
      CONTROL: record(CONTROL, effect, access.data & 1);
      TIME: record(TIME, effect, access.data);
      COMMAND: begin
        record(COMMAND, effect, access.data & 32'h000F_FFFF);
        command_busy.begin_busy(effect, 1);
        if (access.data[19:16] == 6) init_busy.begin_busy(effect, longint'(num_meters) - 2);
      end
      STATUS, ERROR_COUNT: ;
      default: record(access.addr, effect, access.data);
    endcase
  endfunction

  // READ RULES
  // A read returns the register in the cycle before its response rises.
  function void read_response(jt_axi_access access);
    longint unsigned sampled = access.response_cycle - 1;
    bit [31:0] data = access.data;
    string message;
    checked_reads++;
    if (trace)
      $display("jt_axi_regs: cycle %0d %s gave 0x%08h %0d", access.response_cycle, access.describe(),
               data, access.resp);
    if (!mapped(access.addr)) begin
      if (access.resp != 2'b10 || data != 0) fail(access, $sformatf("data 0x%08h, unmapped", data));
      return;
    end
    if (access.resp != 2'b00) begin
      fail(access, "a mapped register must answer OKAY");
      return;
    end

    if (host_owned(access.addr) || access.addr inside {ID, BUILD, TIME}) begin
      bit [31:0] expected = (access.addr == TIME) ? time_at(sampled) : value_at(access.addr, sampled);
      exact_reads++;
      if (data != expected)
        fail(access, $sformatf("data 0x%08h, expected 0x%08h in cycle %0d", data, expected, sampled));
      return;
    end

    // Reserved bits of the other registers
    case (access.addr)
      STATUS: begin
        if (data[31:3] != 0) fail(access, $sformatf("STATUS reserved bits 0x%08h", data));
        message = init_busy.sample(sampled, data[0]);
        if (message != "") fail(access, {"INIT_BUSY ", message});
        message = command_busy.sample(sampled, data[1]);
        if (message != "") fail(access, {"CMD_BUSY ", message});
      end
      COMMAND_TIME, 'h0A4: begin
        if ((data & ~time_mask()) != 0) fail(access, $sformatf("time 0x%08h above the time base", data));
      end
      'h080: if ((data & 32'hFFC0_C0E0) != 0) fail(access, $sformatf("SNAP_MODE reserved bits 0x%08h", data));
      'h084, 'h088: if ((data & 32'hE0FC_0000) != 0) fail(access, $sformatf("rate reserved bits 0x%08h", data));
      'h08C, 'h090: if (data > 32'h00FF_FFFF) fail(access, $sformatf("burst 0x%08h", data));
      'h098, 'h0A0: if (data[31:28] != 0) fail(access, $sformatf("bucket reserved bits 0x%08h", data));
      'h0C8, 'h0D4, 'h0E0: if (data[31:8] != 0) fail(access, $sformatf("byte count reserved bits 0x%08h", data));
      default: ;
    endcase
  endfunction

  function void report(string name);
    $display("%s: host register model checked %0d writes and %0d reads, %0d reads predicted exactly",
             name, checked_writes, checked_reads, exact_reads);
  endfunction
endclass
