// Host registers, time base and command sequencer behind the AXI4-Lite port.
module jt_csr
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int TIME_W     = 32,
    parameter int IDLE_GAP   = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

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

    // FROM THE PIPELINE
    input logic       ing_csr_host_grant,
    input logic       ing_csr_out_of_range,
    input logic       ing_csr_drained,
    input logic       acc_csr_late,
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t    dec_csr_result_r9,     // only the kind and the state are taken
    /* verilator lint_on UNUSEDSIGNAL */
    input profile_t   dec_csr_profile_r9,
    input logic       cnt_csr_valid,
    input count_row_t cnt_csr_row,
    input logic       mem_csr_init_busy,

    // TO THE PIPELINE
    output logic                   csr_ing_enable,
    output logic     [  INDEX_W:0] csr_ing_limit,
    output logic     [STAMP_W-1:0] csr_time,
    output logic                   csr_ing_grant_stop,
    output logic                   csr_ing_host_request,
    output host_op_e               csr_ing_host_op,
    output logic     [INDEX_W-1:0] csr_ing_host_meter,
    output logic                   csr_ing_host_flag,
    output logic     [       31:0] csr_swp_interval,
    output logic                   csr_mem_init_start,
    output profile_t               csr_new_profile,
    output profile_t               csr_acc_old_profile
);

  // SIZES
  localparam int METER_W = $clog2(NUM_METERS);
  localparam int LIMIT_W = METER_W + 1;
  localparam longint unsigned INTERVAL_MAX = sweep_interval_max(
      64'(NUM_METERS), TIME_W, 64'(IDLE_GAP)
  );
  localparam int INTERVAL_W = $clog2(INTERVAL_MAX + 1);
  localparam int STROBE_W = AXI_DATA_W / 8;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'h4A54_434D;
  localparam logic [AXI_DATA_W-1:0] BUILD_VALUE = {
    16'(IDLE_GAP), 2'b00, 6'(TIME_W), 3'b000, 5'(METER_W)
  };
  localparam logic [AXI_DATA_W-1:0] TIME_MASK = 32'((64'd1 << TIME_W) - 1);

  // REGISTER OFFSETS
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_CONTROL = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_METER_LIMIT = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SWEEP_INTERVAL = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] ADDR_TIME = 12'h018;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERROR_COUNT = 12'h01C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND = 12'h020;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND_TIME = 12'h024;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_MODE = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_CIR = 12'h044;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_EIR = 12'h048;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_CBS = 12'h04C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_PROFILE_EBS = 12'h050;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_MODE = 12'h080;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_CIR = 12'h084;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_EIR = 12'h088;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_CBS = 12'h08C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_EBS = 12'h090;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_COMMITTED_LO = 12'h094;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_COMMITTED_HI = 12'h098;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_EXCESS_LO = 12'h09C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_EXCESS_HI = 12'h0A0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_SNAP_TIME = 12'h0A4;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_GREEN_PACKETS = 12'h0C0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_GREEN_BYTES_LO = 12'h0C4;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_GREEN_BYTES_HI = 12'h0C8;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_YELLOW_PACKETS = 12'h0CC;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_YELLOW_BYTES_LO = 12'h0D0;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_YELLOW_BYTES_HI = 12'h0D4;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_RED_PACKETS = 12'h0D8;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_RED_BYTES_LO = 12'h0DC;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COUNT_RED_BYTES_HI = 12'h0E0;

  // FIELD CHECKS
  localparam logic [AXI_DATA_W-1:0] MODE_RESERVED = 32'hFFC0_C0E0;
  localparam logic [AXI_DATA_W-1:0] RATE_RESERVED = 32'hE0FC_0000;
  localparam logic [AXI_DATA_W-1:0] BURST_RESERVED = 32'hFF00_0000;

  // RESPONSES AND OPCODES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [3:0] OPCODE_SNAPSHOT = 4'd1;
  localparam logic [3:0] OPCODE_COMMIT = 4'd2;
  localparam logic [3:0] OPCODE_COMMIT_INIT = 4'd3;
  localparam logic [3:0] OPCODE_COUNT_READ = 4'd4;
  localparam logic [3:0] OPCODE_COUNT_READ_CLEAR = 4'd5;
  localparam logic [3:0] OPCODE_INIT = 4'd6;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_SNAP_REQUEST,
    CMD_SNAP_WAIT,
    CMD_COMMIT_REQUEST,
    CMD_COMMIT_WAIT,
    CMD_COUNT_REQUEST,
    CMD_COUNT_WAIT,
    CMD_INIT_STOP,
    CMD_INIT_DRAIN,
    CMD_INIT_RUN
  } command_state_e;

  // PROFILE LAYOUT
  /* verilator lint_off UNUSEDSIGNAL */  // rates and bursts have words of their own
  function automatic logic [AXI_DATA_W-1:0] mode_word(profile_t profile);
    return {
      10'b0,
      profile.length_adjust,
      2'b0,
      profile.action_red,
      profile.action_yellow,
      profile.action_green,
      3'b0,
      profile.packet_mode,
      profile.color_aware,
      profile.couple,
      profile.mode
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AXI_DATA_W-1:0] rate_word(rate_t rate);
    return {3'b0, rate.expo, 6'b0, rate.mant};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] burst_word(logic [BURST_W-1:0] burst);
    return {8'b0, burst};
  endfunction

  // AXI CHANNEL REGISTERS
  logic                            write_address_full;
  logic                            write_data_full;
  logic           [AXI_ADDR_W-1:0] write_address;
  logic           [AXI_DATA_W-1:0] write_data;
  logic           [  STROBE_W-1:0] write_strobe;
  logic                            write_response_valid;
  logic           [           1:0] write_response;
  logic                            read_address_full;
  logic           [AXI_ADDR_W-1:0] read_address;
  logic                            read_response_valid;
  logic           [AXI_DATA_W-1:0] read_data;
  logic           [           1:0] read_response;
  logic                            write_response_taken;
  logic                            read_response_taken;

  logic                            write_fire;
  logic                            write_ok;
  logic                            write_commit;
  logic                            read_fire;
  logic                            read_ok;
  logic           [AXI_DATA_W-1:0] read_value;

  // REGISTERS
  logic           [    TIME_W-1:0] time_base;
  logic           [   LIMIT_W-1:0] meter_limit;
  logic           [INTERVAL_W-1:0] sweep_interval;
  logic           [AXI_DATA_W-1:0] error_count;
  logic                            late;
  profile_t                        staged_profile;
  profile_t                        snap_profile;
  meter_state_t                    snap_state;
  count_row_t                      count_row;

  // COMMAND STATE
  command_state_e                  command_state;
  command_state_e                  command_state_next;
  logic           [           3:0] command_opcode;  // last accepted command
  logic           [          15:0] command_meter;
  logic                            command_flag;
  logic           [   STAMP_W-1:0] slot_stamp;  // time base of the last slot op
  logic           [   STAMP_W-1:0] command_time;
  logic                            init_seen_busy;
  logic                            init_start;
  logic                            cmd_busy;
  logic                            init_busy;
  logic                            command_legal;
  logic                            command_accept;
  logic                            command_done;
  logic                            snapshot_leaving;
  logic                            commit_leaving;
  logic                            capture_old_profile;
  logic                            capture_snapshot;
  logic                            capture_count;

  // REGISTER WRITE STROBES
  logic                            write_control;
  logic                            write_status;
  logic                            write_meter_limit;
  logic                            write_sweep_interval;
  logic                            time_load;
  logic                            write_error_count;
  logic                            write_profile_mode;
  logic                            write_profile_cir;
  logic                            write_profile_eir;
  logic                            write_profile_cbs;
  logic                            write_profile_ebs;

  // WRITE CHANNELS
  // The three readies are registers, so that no input reaches an output in the
  // same cycle. They are set under READY REGISTERS.
  assign s_axi_bvalid = write_response_valid;
  assign s_axi_bresp  = write_response;

  assign write_fire   = write_address_full && write_data_full && !write_response_valid;
  assign write_commit = write_fire && write_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_full <= 1'b0;
      write_address <= '0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      write_address_full <= 1'b1;
      write_address <= s_axi_awaddr;
    end else if (write_response_valid && s_axi_bready) begin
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
    end else if (write_response_valid && s_axi_bready) begin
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
    end else if (s_axi_bready) begin
      write_response_valid <= 1'b0;
    end
  end

  // WRITE DECODE
  assign command_legal = !cmd_busy && !init_busy &&
      (write_data[19:16] == OPCODE_INIT ? !csr_ing_enable :
       write_data[19:16] inside {[OPCODE_SNAPSHOT : OPCODE_COUNT_READ_CLEAR]} &&
       write_data[15:0] < 16'(NUM_METERS));

  always_comb begin
    write_ok = 1'b0;
    unique case (write_address)
      ADDR_CONTROL: write_ok = !(write_data[0] && init_busy);
      ADDR_STATUS: write_ok = 1'b1;
      ADDR_METER_LIMIT: write_ok = write_data <= AXI_DATA_W'(NUM_METERS);
      ADDR_SWEEP_INTERVAL: write_ok = write_data != '0 && write_data <= AXI_DATA_W'(INTERVAL_MAX);
      ADDR_TIME: write_ok = !csr_ing_enable && (write_data & ~TIME_MASK) == '0;
      ADDR_ERROR_COUNT: write_ok = 1'b1;
      ADDR_COMMAND: write_ok = command_legal;
      ADDR_PROFILE_MODE:
      write_ok = (write_data & MODE_RESERVED) == '0 && write_data[1:0] != 2'd3 &&
          write_data[9:8] != 2'd3 && write_data[11:10] != 2'd3 && write_data[13:12] != 2'd3;
      ADDR_PROFILE_CIR, ADDR_PROFILE_EIR: write_ok = (write_data & RATE_RESERVED) == '0;
      ADDR_PROFILE_CBS, ADDR_PROFILE_EBS: write_ok = (write_data & BURST_RESERVED) == '0;
      default: write_ok = 1'b0;
    endcase
    if (write_strobe != '1) write_ok = 1'b0;
  end

  assign write_control = write_commit && write_address == ADDR_CONTROL;
  assign write_status = write_commit && write_address == ADDR_STATUS;
  assign write_meter_limit = write_commit && write_address == ADDR_METER_LIMIT;
  assign write_sweep_interval = write_commit && write_address == ADDR_SWEEP_INTERVAL;
  assign time_load = write_commit && write_address == ADDR_TIME;
  assign write_error_count = write_commit && write_address == ADDR_ERROR_COUNT;
  assign command_accept = write_commit && write_address == ADDR_COMMAND;
  assign write_profile_mode = write_commit && write_address == ADDR_PROFILE_MODE;
  assign write_profile_cir = write_commit && write_address == ADDR_PROFILE_CIR;
  assign write_profile_eir = write_commit && write_address == ADDR_PROFILE_EIR;
  assign write_profile_cbs = write_commit && write_address == ADDR_PROFILE_CBS;
  assign write_profile_ebs = write_commit && write_address == ADDR_PROFILE_EBS;

  // READ CHANNELS
  assign s_axi_rvalid = read_response_valid;
  assign s_axi_rdata = read_data;
  assign s_axi_rresp = read_response;

  assign read_fire = read_address_full && !read_response_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_full <= 1'b0;
      read_address <= '0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      read_address_full <= 1'b1;
      read_address <= s_axi_araddr;
    end else if (read_response_valid && s_axi_rready) begin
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
    end else if (s_axi_rready) begin
      read_response_valid <= 1'b0;
    end
  end

  // READY REGISTERS
  // A ready is low in reset and in the first cycle after it, and then shows that
  // its channel register is empty. It falls with its own handshake and rises at
  // the edge that takes the response.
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
      ADDR_CONTROL: read_value = AXI_DATA_W'(csr_ing_enable);
      ADDR_STATUS: read_value = AXI_DATA_W'({late, cmd_busy, init_busy});
      ADDR_METER_LIMIT: read_value = AXI_DATA_W'(meter_limit);
      ADDR_SWEEP_INTERVAL: read_value = AXI_DATA_W'(sweep_interval);
      ADDR_TIME: read_value = AXI_DATA_W'(time_base);
      ADDR_ERROR_COUNT: read_value = error_count;
      ADDR_COMMAND: read_value = AXI_DATA_W'({command_opcode, command_meter});
      ADDR_COMMAND_TIME: read_value = command_time;
      ADDR_PROFILE_MODE: read_value = mode_word(staged_profile);
      ADDR_PROFILE_CIR: read_value = rate_word(staged_profile.cir);
      ADDR_PROFILE_EIR: read_value = rate_word(staged_profile.eir);
      ADDR_PROFILE_CBS: read_value = burst_word(staged_profile.cbs);
      ADDR_PROFILE_EBS: read_value = burst_word(staged_profile.ebs);
      ADDR_SNAP_MODE: read_value = mode_word(snap_profile);
      ADDR_SNAP_CIR: read_value = rate_word(snap_profile.cir);
      ADDR_SNAP_EIR: read_value = rate_word(snap_profile.eir);
      ADDR_SNAP_CBS: read_value = burst_word(snap_profile.cbs);
      ADDR_SNAP_EBS: read_value = burst_word(snap_profile.ebs);
      ADDR_SNAP_COMMITTED_LO: read_value = snap_state.committed[31:0];
      ADDR_SNAP_COMMITTED_HI: read_value = AXI_DATA_W'(snap_state.committed[BUCKET_W-1:32]);
      ADDR_SNAP_EXCESS_LO: read_value = snap_state.excess[31:0];
      ADDR_SNAP_EXCESS_HI: read_value = AXI_DATA_W'(snap_state.excess[BUCKET_W-1:32]);
      ADDR_SNAP_TIME: read_value = snap_state.stamp;
      ADDR_COUNT_GREEN_PACKETS: read_value = count_row[COLOR_GREEN].packets;
      ADDR_COUNT_GREEN_BYTES_LO: read_value = count_row[COLOR_GREEN].bytes[31:0];
      ADDR_COUNT_GREEN_BYTES_HI:
      read_value = AXI_DATA_W'(count_row[COLOR_GREEN].bytes[BYTE_COUNT_W-1:32]);
      ADDR_COUNT_YELLOW_PACKETS: read_value = count_row[COLOR_YELLOW].packets;
      ADDR_COUNT_YELLOW_BYTES_LO: read_value = count_row[COLOR_YELLOW].bytes[31:0];
      ADDR_COUNT_YELLOW_BYTES_HI:
      read_value = AXI_DATA_W'(count_row[COLOR_YELLOW].bytes[BYTE_COUNT_W-1:32]);
      ADDR_COUNT_RED_PACKETS: read_value = count_row[COLOR_RED].packets;
      ADDR_COUNT_RED_BYTES_LO: read_value = count_row[COLOR_RED].bytes[31:0];
      ADDR_COUNT_RED_BYTES_HI:
      read_value = AXI_DATA_W'(count_row[COLOR_RED].bytes[BYTE_COUNT_W-1:32]);
      default: read_ok = 1'b0;
    endcase
  end

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_base <= '0;
    else if (time_load) time_base <= write_data[TIME_W-1:0];
    else time_base <= time_base + 1'b1;
  end

  assign csr_time = STAMP_W'(time_base);

  // CONTROL AND LIMITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_ing_enable <= 1'b0;
    else if (write_control) csr_ing_enable <= write_data[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meter_limit <= LIMIT_W'(NUM_METERS);
    else if (write_meter_limit) meter_limit <= write_data[LIMIT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_interval <= INTERVAL_W'(INTERVAL_MAX);
    else if (write_sweep_interval) sweep_interval <= write_data[INTERVAL_W-1:0];
  end

  assign csr_ing_limit = (INDEX_W + 1)'(meter_limit);
  assign csr_swp_interval = 32'(sweep_interval);

  // ERROR COUNT AND LATE
  // A pulse in the clearing cycle is counted after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_count <= '0;
    else if (write_error_count) error_count <= AXI_DATA_W'(ing_csr_out_of_range);
    else if (ing_csr_out_of_range && error_count != '1) error_count <= error_count + 1'b1;
  end

  // A late report in the clearing cycle wins, so that it is never lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late <= 1'b0;
    else if (acc_csr_late) late <= 1'b1;
    else if (write_status && write_data[2]) late <= 1'b0;
  end

  // STAGED PROFILE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_profile <= '0;
    end else begin
      if (write_profile_mode) begin
        staged_profile.mode <= mode_e'(write_data[1:0]);
        staged_profile.couple <= write_data[2];
        staged_profile.color_aware <= write_data[3];
        staged_profile.packet_mode <= write_data[4];
        staged_profile.action_green <= action_e'(write_data[9:8]);
        staged_profile.action_yellow <= action_e'(write_data[11:10]);
        staged_profile.action_red <= action_e'(write_data[13:12]);
        staged_profile.length_adjust <= write_data[21:16];
      end
      if (write_profile_cir) begin
        staged_profile.cir.mant <= write_data[MANT_W-1:0];
        staged_profile.cir.expo <= write_data[24+:EXP_W];
      end
      if (write_profile_eir) begin
        staged_profile.eir.mant <= write_data[MANT_W-1:0];
        staged_profile.eir.expo <= write_data[24+:EXP_W];
      end
      if (write_profile_cbs) staged_profile.cbs <= write_data[BURST_W-1:0];
      if (write_profile_ebs) staged_profile.ebs <= write_data[BURST_W-1:0];
    end
  end

  // COMMAND SEQUENCER
  assign snapshot_leaving = !hold && dec_csr_result_r9.op.kind == OP_SNAPSHOT;
  assign commit_leaving = !hold && dec_csr_result_r9.op.kind == OP_COMMIT;

  assign capture_old_profile = command_state == CMD_SNAP_WAIT && snapshot_leaving &&
      command_opcode inside {OPCODE_COMMIT, OPCODE_COMMIT_INIT};
  assign capture_snapshot = command_state == CMD_SNAP_WAIT && snapshot_leaving &&
      command_opcode == OPCODE_SNAPSHOT || command_state == CMD_COMMIT_WAIT && commit_leaving;
  assign capture_count = command_state == CMD_COUNT_WAIT && cnt_csr_valid;
  assign command_done = capture_snapshot || capture_count ||
      command_state == CMD_INIT_RUN && init_seen_busy && !mem_csr_init_busy;

  always_comb begin
    command_state_next = command_state;
    unique case (command_state)
      CMD_IDLE:
      if (command_accept) begin
        unique case (write_data[19:16])
          OPCODE_SNAPSHOT, OPCODE_COMMIT, OPCODE_COMMIT_INIT: command_state_next = CMD_SNAP_REQUEST;
          OPCODE_COUNT_READ, OPCODE_COUNT_READ_CLEAR: command_state_next = CMD_COUNT_REQUEST;
          default: command_state_next = CMD_INIT_STOP;
        endcase
      end
      CMD_SNAP_REQUEST: if (ing_csr_host_grant) command_state_next = CMD_SNAP_WAIT;
      CMD_SNAP_WAIT:
      if (capture_old_profile) command_state_next = CMD_COMMIT_REQUEST;
      else if (capture_snapshot) command_state_next = CMD_IDLE;
      CMD_COMMIT_REQUEST: if (ing_csr_host_grant) command_state_next = CMD_COMMIT_WAIT;
      CMD_COMMIT_WAIT: if (capture_snapshot) command_state_next = CMD_IDLE;
      CMD_COUNT_REQUEST: if (ing_csr_host_grant) command_state_next = CMD_COUNT_WAIT;
      CMD_COUNT_WAIT: if (capture_count) command_state_next = CMD_IDLE;
      CMD_INIT_STOP: command_state_next = CMD_INIT_DRAIN;
      CMD_INIT_DRAIN: if (ing_csr_drained) command_state_next = CMD_INIT_RUN;
      CMD_INIT_RUN: if (command_done) command_state_next = CMD_IDLE;
      default: command_state_next = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_state <= CMD_IDLE;
    else command_state <= command_state_next;
  end

  // Command register and private copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_opcode <= '0;
      command_meter  <= '0;
      command_flag   <= 1'b0;
    end else if (command_accept) begin
      command_opcode <= write_data[19:16];
      command_meter  <= write_data[15:0];
      command_flag   <= write_data[19:16] inside {OPCODE_COMMIT_INIT, OPCODE_COUNT_READ_CLEAR};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_new_profile <= '0;
    else if (command_accept && write_data[19:16] inside {OPCODE_COMMIT, OPCODE_COMMIT_INIT})
      csr_new_profile <= staged_profile;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_acc_old_profile <= '0;
    else if (capture_old_profile) csr_acc_old_profile <= dec_csr_profile_r9;
  end

  // Slot requests
  assign csr_ing_host_request = command_state inside {CMD_SNAP_REQUEST, CMD_COMMIT_REQUEST,
                                                      CMD_COUNT_REQUEST};
  assign csr_ing_host_meter = command_meter[INDEX_W-1:0];
  assign csr_ing_host_flag = command_flag && command_state != CMD_SNAP_REQUEST;

  always_comb begin
    unique case (command_state)
      CMD_COMMIT_REQUEST: csr_ing_host_op = HOST_COMMIT;
      CMD_COUNT_REQUEST: csr_ing_host_op = HOST_COUNT;
      default: csr_ing_host_op = HOST_SNAPSHOT;
    endcase
  end

  // The stamp of a slot op is the time base in its grant cycle. Init takes the
  // time base in the cycle its start pulse is raised.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_stamp <= '0;
    else if (csr_ing_host_request && ing_csr_host_grant || init_start) slot_stamp <= csr_time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_time <= '0;
    else if (command_done) command_time <= slot_stamp;
  end

  // Init on command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start <= 1'b0;
      init_seen_busy <= 1'b0;
    end else begin
      init_start <= command_state == CMD_INIT_DRAIN && ing_csr_drained;
      if (command_state != CMD_INIT_RUN) init_seen_busy <= 1'b0;
      else if (mem_csr_init_busy) init_seen_busy <= 1'b1;
    end
  end

  assign csr_mem_init_start = init_start;
  assign cmd_busy = command_state != CMD_IDLE;
  assign init_busy = command_state inside {CMD_INIT_STOP, CMD_INIT_DRAIN, CMD_INIT_RUN} ||
      mem_csr_init_busy;
  assign csr_ing_grant_stop = init_busy;

  // READBACK REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_profile <= '0;
      snap_state   <= '0;
    end else if (capture_snapshot) begin
      snap_profile <= dec_csr_profile_r9;
      snap_state   <= dec_csr_result_r9.state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_row <= '0;
    else if (capture_count) count_row <= cnt_csr_row;
  end

endmodule
