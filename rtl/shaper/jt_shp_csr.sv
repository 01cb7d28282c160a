// Shaper host registers, time base, counts and command sequencer behind AXI4-Lite.
module jt_shp_csr
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int CAL_SLOTS  = 4096
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] s_axi_awprot,   // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] s_axi_arprot,   // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,

    // FROM THE BLOCK
    input logic hin_csr_duplicate,
    input logic hin_csr_out_of_range,
    input logic mem_csr_init_busy,

    // TIME BASE
    output logic [TIME_W-1:0] csr_time,

    // HOST OPS
    output logic      csr_sel_host_valid,
    output host_op_t  csr_sel_host_op,
    input  logic      sel_csr_host_grant,
    input  flags_t    sel_csr_read_flags,
    output profile_t  csr_commit_profile,
    input  logic      upd_csr_done,
    input  readback_t upd_csr_readback
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int STROBE_W = AXI_DATA_W / 8;
  localparam int INDEX_LIMIT_W = QUEUE_W + 1;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'h4A54_5348;
  localparam logic [AXI_DATA_W-1:0] BUILD_VALUE = {
    19'b0, 5'($clog2(CAL_SLOTS)), 3'b0, 5'($clog2(NUM_QUEUES))
  };

  // REGISTER OFFSETS
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_LO = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME_HI = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_DUPLICATE_COUNT = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RANGE_COUNT = 12'h018;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_INTERVAL = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_TOLERANCE_LO = 12'h044;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_TOLERANCE_HI = 12'h048;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_CONTROL = 12'h04C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_INTERVAL = 12'h080;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_TOLERANCE_LO = 12'h084;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_TOLERANCE_HI = 12'h088;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_CONTROL = 12'h08C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_TAT_FRAC = 12'h090;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_TAT_LO = 12'h094;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_TAT_HI = 12'h098;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ_FLAGS = 12'h09C;

  // FIELD CHECKS
  localparam logic [AXI_DATA_W-1:0] INTERVAL_RESERVED = 32'hE0FC_0000;
  localparam logic [AXI_DATA_W-1:0] TOLERANCE_HI_RESERVED = 32'hFFFF_F000;
  localparam logic [AXI_DATA_W-1:0] CONTROL_RESERVED = 32'hFFFF_C0FE;

  // RESPONSES AND OPCODES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [2:0] OPCODE_COMMIT = 3'd1;
  localparam logic [2:0] OPCODE_COMMIT_REFILL = 3'd2;
  localparam logic [2:0] OPCODE_READ = 3'd3;

  // COMMAND WORD
  typedef struct packed {
    logic [2:0]         opcode;
    logic [1:0]         target;
    logic [QUEUE_W-1:0] index;
  } command_t;

  // PROFILE LAYOUT
  function automatic logic [AXI_DATA_W-1:0] interval_word(interval_t interval);
    return {3'b0, interval.expo, 6'b0, interval.mant};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] control_word(logic enable,
                                                         logic [ADJUST_W-1:0] adjust);
    return {18'b0, adjust, 7'b0, enable};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] flags_word(flags_t flags);
    return {27'b0, flags.calendar, flags.service, flags.ok, flags.head, flags.enable};
  endfunction

  // AXI CHANNEL REGISTERS
  logic                    write_address_full;
  logic                    write_data_full;
  logic [  AXI_ADDR_W-1:0] write_address;
  logic [  AXI_DATA_W-1:0] write_data;
  logic [    STROBE_W-1:0] write_strobe;
  logic                    write_response_valid;
  logic [             1:0] write_response;
  logic                    read_address_full;
  logic [  AXI_ADDR_W-1:0] read_address;
  logic                    read_response_valid;
  logic [  AXI_DATA_W-1:0] read_data;
  logic [             1:0] read_response;
  logic                    write_response_taken;
  logic                    read_response_taken;

  logic                    write_fire;
  logic                    write_ok;
  logic                    write_commit;
  logic                    read_fire;
  logic                    read_ok;
  logic [  AXI_DATA_W-1:0] read_value;

  // REGISTERS
  logic [      TIME_W-1:0] time_base;
  logic [AXI_DATA_W-1:0]   time_high;
  logic [AXI_DATA_W-1:0]   duplicate_count;
  logic [AXI_DATA_W-1:0]   range_count;
  profile_t                staged_profile;
  command_t                command;
  readback_t               read_result;
  flags_t                  read_flags;

  // WRITE DECODE
  command_t                command_written;
  logic                    command_legal;
  logic                    write_duplicate_count;
  logic                    write_range_count;
  logic                    command_accept;
  logic                    write_profile_interval;
  logic                    write_profile_tolerance_lo;
  logic                    write_profile_tolerance_hi;
  logic                    write_profile_control;
  logic                    read_time_lo;

  // COMMAND STATE
  logic                    command_wait;  // granted, result not yet back
  logic                    cmd_busy;
  logic                    command_done;
  op_kind_e                accepted_kind;
  target_e                 accepted_target;

  // WRITE CHANNELS
  // The three readies are registers, so that no input reaches an output in
  // the same cycle. They are set under READY REGISTERS.
  assign s_axi_bvalid = write_response_valid;
  assign s_axi_bresp = write_response;

  assign write_fire = write_address_full && write_data_full && !write_response_valid;
  assign write_commit = write_fire && write_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_full <= 1'b0;
      write_address <= '0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      write_address_full <= 1'b1;
      write_address <= s_axi_awaddr;
    end else if (write_response_taken) begin
      write_address_full <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_data_full <= 1'b0;
      write_data <= '0;
      write_strobe <= '0;
    end else if (s_axi_wvalid && s_axi_wready) begin
      write_data_full <= 1'b1;
      write_data <= s_axi_wdata;
      write_strobe <= s_axi_wstrb;
    end else if (write_response_taken) begin
      write_data_full <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_response_valid <= 1'b0;
      write_response <= RESP_OKAY;
    end else if (write_fire) begin
      write_response_valid <= 1'b1;
      write_response <= write_ok ? RESP_OKAY : RESP_SLVERR;
    end else if (write_response_taken) begin
      write_response_valid <= 1'b0;
    end
  end

  // WRITE DECODE
  assign command_written = command_t'({
    write_data[22:20], write_data[17:16], write_data[QUEUE_W-1:0]
  });

  always_comb begin
    command_legal = !cmd_busy && !mem_csr_init_busy &&
        command_written.opcode inside {OPCODE_COMMIT, OPCODE_COMMIT_REFILL, OPCODE_READ};
    unique case (command_written.target)
      TARGET_QUEUE:
      if (INDEX_LIMIT_W'(command_written.index) >= INDEX_LIMIT_W'(NUM_QUEUES)) begin
        command_legal = 1'b0;
      end
      TARGET_NODE:
      if (INDEX_LIMIT_W'(command_written.index) >= INDEX_LIMIT_W'(NUM_NODES)) begin
        command_legal = 1'b0;
      end
      TARGET_PORT: ;
      default: command_legal = 1'b0;
    endcase
  end

  always_comb begin
    write_ok = 1'b0;
    unique case (write_address)
      ADDR_DUPLICATE_COUNT, ADDR_RANGE_COUNT, ADDR_PROFILE_TOLERANCE_LO: write_ok = 1'b1;
      ADDR_COMMAND: write_ok = command_legal;
      ADDR_PROFILE_INTERVAL: write_ok = (write_data & INTERVAL_RESERVED) == '0;
      ADDR_PROFILE_TOLERANCE_HI: write_ok = (write_data & TOLERANCE_HI_RESERVED) == '0;
      ADDR_PROFILE_CONTROL: write_ok = (write_data & CONTROL_RESERVED) == '0;
      default: write_ok = 1'b0;
    endcase
    if (write_strobe != '1) write_ok = 1'b0;
  end

  assign write_duplicate_count = write_commit && write_address == ADDR_DUPLICATE_COUNT;
  assign write_range_count = write_commit && write_address == ADDR_RANGE_COUNT;
  assign command_accept = write_commit && write_address == ADDR_COMMAND;
  assign write_profile_interval = write_commit && write_address == ADDR_PROFILE_INTERVAL;
  assign write_profile_tolerance_lo = write_commit && write_address == ADDR_PROFILE_TOLERANCE_LO;
  assign write_profile_tolerance_hi = write_commit && write_address == ADDR_PROFILE_TOLERANCE_HI;
  assign write_profile_control = write_commit && write_address == ADDR_PROFILE_CONTROL;

  // READ CHANNELS
  assign s_axi_rvalid = read_response_valid;
  assign s_axi_rdata = read_data;
  assign s_axi_rresp = read_response;

  assign read_fire = read_address_full && !read_response_valid;
  assign read_time_lo = read_fire && read_address == ADDR_TIME_LO;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_full <= 1'b0;
      read_address <= '0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      read_address_full <= 1'b1;
      read_address <= s_axi_araddr;
    end else if (read_response_taken) begin
      read_address_full <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_response_valid <= 1'b0;
      read_data <= '0;
      read_response <= RESP_OKAY;
    end else if (read_fire) begin
      read_response_valid <= 1'b1;
      read_data <= read_value;
      read_response <= read_ok ? RESP_OKAY : RESP_SLVERR;
    end else if (read_response_taken) begin
      read_response_valid <= 1'b0;
    end
  end

  // READY REGISTERS
  // A ready is low in reset and in the first cycle after it, and then shows
  // that its channel register is empty. It falls with its own handshake and
  // rises at the edge that takes the response.
  assign write_response_taken = write_response_valid && s_axi_bready;
  assign read_response_taken  = read_response_valid && s_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axi_awready <= 1'b0;
    else if (s_axi_awvalid && s_axi_awready) s_axi_awready <= 1'b0;
    else if (write_response_taken || !write_address_full) s_axi_awready <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axi_wready <= 1'b0;
    else if (s_axi_wvalid && s_axi_wready) s_axi_wready <= 1'b0;
    else if (write_response_taken || !write_data_full) s_axi_wready <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axi_arready <= 1'b0;
    else if (s_axi_arvalid && s_axi_arready) s_axi_arready <= 1'b0;
    else if (read_response_taken || !read_address_full) s_axi_arready <= 1'b1;
  end

  // READ DECODE
  always_comb begin
    read_ok = 1'b1;
    read_value = '0;
    unique case (read_address)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = BUILD_VALUE;
      ADDR_STATUS: read_value = AXI_DATA_W'({cmd_busy, mem_csr_init_busy});
      ADDR_TIME_LO: read_value = time_base[AXI_DATA_W-1:0];
      ADDR_TIME_HI: read_value = time_high;
      ADDR_DUPLICATE_COUNT: read_value = duplicate_count;
      ADDR_RANGE_COUNT: read_value = range_count;
      ADDR_COMMAND:
      read_value = {9'b0, command.opcode, 2'b0, command.target, 4'b0, command.index};
      ADDR_PROFILE_INTERVAL: read_value = interval_word(staged_profile.interval);
      ADDR_PROFILE_TOLERANCE_LO: read_value = staged_profile.tolerance[31:0];
      ADDR_PROFILE_TOLERANCE_HI: read_value = AXI_DATA_W'(staged_profile.tolerance[TOL_W-1:32]);
      ADDR_PROFILE_CONTROL: read_value = control_word(staged_profile.enable, staged_profile.adjust);
      ADDR_READ_INTERVAL: read_value = interval_word(read_result.profile.interval);
      ADDR_READ_TOLERANCE_LO: read_value = read_result.profile.tolerance[31:0];
      ADDR_READ_TOLERANCE_HI:
      read_value = AXI_DATA_W'(read_result.profile.tolerance[TOL_W-1:32]);
      ADDR_READ_CONTROL: read_value = control_word(read_result.profile.enable, read_result.profile.adjust);
      ADDR_READ_TAT_FRAC: read_value = AXI_DATA_W'(read_result.tat[FRAC_W-1:0]);
      ADDR_READ_TAT_LO: read_value = read_result.tat[FRAC_W+:32];
      ADDR_READ_TAT_HI: read_value = read_result.tat[FRAC_W+32+:32];
      ADDR_READ_FLAGS: read_value = flags_word(read_flags);
      default: read_ok = 1'b0;
    endcase
  end

  // TIME BASE
  // The high half is latched with the low half that is read, so that the
  // two reads give one consistent 64-bit time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_base <= '0;
    else time_base <= time_base + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_high <= '0;
    else if (read_time_lo) time_high <= time_base[TIME_W-1:AXI_DATA_W];
  end

  assign csr_time = time_base;

  // HEAD COUNTS
  // A head counted in the clearing cycle is counted after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) duplicate_count <= '0;
    else if (write_duplicate_count) duplicate_count <= AXI_DATA_W'(hin_csr_duplicate);
    else if (hin_csr_duplicate && duplicate_count != '1) duplicate_count <= duplicate_count + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) range_count <= '0;
    else if (write_range_count) range_count <= AXI_DATA_W'(hin_csr_out_of_range);
    else if (hin_csr_out_of_range && range_count != '1) range_count <= range_count + 1'b1;
  end

  // STAGED PROFILE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_profile <= '0;
    end else begin
      if (write_profile_interval) begin
        staged_profile.interval.mant <= write_data[MANT_W-1:0];
        staged_profile.interval.expo <= write_data[24+:EXP_W];
      end
      if (write_profile_tolerance_lo) staged_profile.tolerance[31:0] <= write_data;
      if (write_profile_tolerance_hi) begin
        staged_profile.tolerance[TOL_W-1:32] <= write_data[TOL_W-33:0];
      end
      if (write_profile_control) begin
        staged_profile.enable <= write_data[0];
        staged_profile.adjust <= write_data[8+:ADJUST_W];
      end
    end
  end

  // COMMAND SEQUENCER
  // A command is busy from its acceptance until its op is written back. The
  // request is held until the selector grants it a slot.
  assign accepted_kind = command_written.opcode == OPCODE_READ ? OP_READ : OP_COMMIT;
  assign accepted_target = target_e'(command_written.target);
  assign cmd_busy = csr_sel_host_valid || command_wait;
  assign command_done = command_wait && upd_csr_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sel_host_valid <= 1'b0;
      command_wait <= 1'b0;
    end else begin
      if (command_accept) csr_sel_host_valid <= 1'b1;
      else if (sel_csr_host_grant) csr_sel_host_valid <= 1'b0;

      if (csr_sel_host_valid && sel_csr_host_grant) command_wait <= 1'b1;
      else if (command_done) command_wait <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command <= '0;
      csr_sel_host_op <= '0;
    end else if (command_accept) begin
      command <= command_written;
      csr_sel_host_op.kind <= accepted_kind;
      csr_sel_host_op.target <= accepted_target;
      csr_sel_host_op.index <= accepted_target == TARGET_PORT ? '0 : command_written.index;
      csr_sel_host_op.refill <= command_written.opcode == OPCODE_COMMIT_REFILL;
      csr_sel_host_op.enable <= accepted_kind == OP_COMMIT && staged_profile.enable;
    end
  end

  // The private copy stays fixed until the command is done, whatever the
  // host writes to the staged profile meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_commit_profile <= '0;
    else if (command_accept && accepted_kind == OP_COMMIT) csr_commit_profile <= staged_profile;
  end

  // READBACK REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_result <= '0;
      read_flags  <= '0;
    end else if (command_done) begin
      read_result <= upd_csr_readback;
      read_flags  <= sel_csr_read_flags;
    end
  end

endmodule
