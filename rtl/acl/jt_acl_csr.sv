// ACL host registers, staged entries and the command in flight behind AXI4-Lite.
module jt_acl_csr
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS     = 256,
    parameter int LEVELS        = 4,
    parameter int LEVEL_SIZE    = 4096,
    parameter int WAYS          = 8,
    parameter int ROWS          = 2048,
    parameter int RULE_IDS      = 8192,
    parameter int SPILL_ENTRIES = 32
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

    // FROM THE PIPELINE
    input logic                                  ing_csr_grant,
    input logic                                  ing_csr_error,
    input completion_t [TABLE_RESULT:TABLE_ROOT] units_csr_completion, // by table code

    // TO THE PIPELINE
    output logic                    csr_ing_pending,
    output command_t                csr_ing_command,
    output logic     [ STAGE_W-1:0] csr_units_data,
    output logic     [RESULT_W-1:0] csr_res_global_default
);

  localparam int TABLES = int'(TABLE_RESULT) + 1;
  localparam int STROBE_W = AXI_DATA_W / 8;
  localparam int TABLE_W = $bits(table_e);
  localparam int WAY_LIMIT_W = WAY_INDEX_W + 1;
  localparam int ROW_INDEX_W = INDEX_W - WAY_INDEX_W;

  localparam logic [AXI_DATA_W-1:0] ID_VALUE = 32'h4A54_414C;
  localparam logic [AXI_DATA_W-1:0] BUILD_VALUE = {
    2'b0,
    6'(SPILL_ENTRIES),
    4'($clog2(RULE_IDS)),
    4'(WAYS),
    4'($clog2(ROWS)),
    4'($clog2(LEVEL_SIZE)),
    4'(LEVELS),
    4'($clog2(NUM_LISTS))
  };

  // REGISTER OFFSETS
  localparam logic [AXI_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ERROR_COUNT = 12'h010;
  localparam logic [AXI_ADDR_W-1:0] ADDR_GLOBAL_DEFAULT = 12'h014;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE0 = 12'h040;
  localparam logic [AXI_ADDR_W-1:0] ADDR_READ0 = 12'h060;

  // The eight STAGE and eight READ words each fill one aligned 32-byte block.
  localparam int WORD_LSB = 2;
  localparam int BLOCK_LSB = WORD_LSB + $clog2(STAGE_WORDS);
  localparam int WORD_SELECT_W = BLOCK_LSB - WORD_LSB;

  // COMMAND FIELDS
  localparam int COMMAND_TABLE_LSB = 16;
  localparam int COMMAND_READ_BIT = 24;

  // RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] entry_words_t;

  localparam int BLOCK_W = AXI_ADDR_W - BLOCK_LSB;
  localparam logic [BLOCK_W-1:0] BLOCK_STAGE = ADDR_STAGE0[AXI_ADDR_W-1:BLOCK_LSB];
  localparam logic [BLOCK_W-1:0] BLOCK_READ = ADDR_READ0[AXI_ADDR_W-1:BLOCK_LSB];

  function automatic logic [AXI_DATA_W-1:0] command_word(command_t command);
    logic [AXI_DATA_W-1:0] word;
    word = '0;
    word[INDEX_W-1:0] = command.index;
    word[COMMAND_TABLE_LSB+:TABLE_W] = command.target;
    word[COMMAND_READ_BIT] = command.read;
    return word;
  endfunction

  // AXI CHANNEL REGISTERS
  logic                             write_address_full;
  logic                             write_data_full;
  logic         [   AXI_ADDR_W-1:0] write_address;
  logic         [   AXI_DATA_W-1:0] write_data;
  logic         [     STROBE_W-1:0] write_strobe;
  logic                             write_response_valid;
  logic         [              1:0] write_response;
  logic                             read_address_full;
  logic         [   AXI_ADDR_W-1:0] read_address;
  logic                             read_response_valid;
  logic         [   AXI_DATA_W-1:0] read_data;
  logic         [              1:0] read_response;
  logic                             write_response_taken;
  logic                             read_response_taken;

  logic                             write_fire;
  logic                             write_ok;
  logic                             write_commit;
  logic                             write_wait;
  logic                             read_fire;
  logic                             read_ok;
  logic         [   AXI_DATA_W-1:0] read_value;

  // REGISTERS
  entry_words_t                     stage_words;
  entry_words_t                     read_words;
  command_t                         command;
  logic         [   AXI_DATA_W-1:0] error_count;
  logic         [     RESULT_W-1:0] global_default;
  logic                             cmd_busy;
  logic                             cmd_pending;

  // WRITE DECODE
  command_t                         command_written;
  logic         [      TABLE_W-1:0] table_written;
  logic         [  ROW_INDEX_W-1:0] row_written;
  logic         [  WAY_INDEX_W-1:0] way_written;
  logic                             command_legal;
  logic                             write_command;
  logic                             write_stage;
  logic                             write_error_count;
  logic                             write_global_default;
  logic                             command_accept;
  logic         [WORD_SELECT_W-1:0] write_word;
  logic                             write_aligned;
  logic                             write_in_stage;
  logic                             read_aligned;
  logic                             read_in_stage;
  logic                             read_in_readback;
  logic         [WORD_SELECT_W-1:0] read_word;

  // COMPLETION
  logic                             completion_done;
  logic         [      STAGE_W-1:0] completion_data;
  logic                             command_done;

  // WRITE CHANNELS
  // The three readies are registers, so that no input reaches an output in
  // the same cycle. They are set under READY REGISTERS.
  assign s_axi_bvalid = write_response_valid;
  assign s_axi_bresp = write_response;

  // A legal command write waits with both channels full while the previous
  // command is in flight. Its response rises at the edge that accepts it.
  assign write_wait = write_command && write_ok && cmd_busy;
  assign write_fire = write_address_full && write_data_full && !write_response_valid && !write_wait;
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

  // COMMAND CHECK
  assign table_written = write_data[COMMAND_TABLE_LSB+:TABLE_W];
  assign row_written = write_data[WAY_INDEX_W+:ROW_INDEX_W];
  assign way_written = write_data[WAY_INDEX_W-1:0];

  assign command_written.read = write_data[COMMAND_READ_BIT];
  assign command_written.target = table_e'(table_written);
  assign command_written.index = write_data[INDEX_W-1:0];

  always_comb begin
    command_legal = 1'b0;
    unique case (table_written)
      TABLE_ROOT: command_legal = command_written.index < INDEX_W'(NUM_LISTS);
      TABLE_LEVEL1, TABLE_LEVEL2, TABLE_LEVEL3, TABLE_LEVEL4:
      command_legal = table_written <= TABLE_W'(LEVELS) &&
          command_written.index < INDEX_W'(LEVEL_SIZE);
      TABLE_BUCKET:
      command_legal = row_written < ROW_INDEX_W'(ROWS) && {1'b0, way_written} < WAY_LIMIT_W'(WAYS);
      TABLE_SPILL: command_legal = command_written.index < INDEX_W'(SPILL_ENTRIES);
      TABLE_RESULT: command_legal = command_written.index < INDEX_W'(RULE_IDS);
      default: command_legal = 1'b0;
    endcase
  end

  // WRITE DECODE
  assign write_aligned  = write_address[WORD_LSB-1:0] == '0;
  assign write_in_stage = write_aligned && write_address[AXI_ADDR_W-1:BLOCK_LSB] == BLOCK_STAGE;

  always_comb begin
    write_ok = 1'b0;
    unique case (write_address)
      ADDR_COMMAND: write_ok = command_legal;
      ADDR_ERROR_COUNT, ADDR_GLOBAL_DEFAULT: write_ok = 1'b1;
      default: write_ok = write_in_stage;
    endcase
    if (write_strobe != '1) write_ok = 1'b0;
  end

  assign write_command = write_address == ADDR_COMMAND;
  assign write_word = write_address[WORD_LSB+:WORD_SELECT_W];
  assign write_stage = write_commit && write_in_stage;
  assign write_error_count = write_commit && write_address == ADDR_ERROR_COUNT;
  assign write_global_default = write_commit && write_address == ADDR_GLOBAL_DEFAULT;
  assign command_accept = write_commit && write_command;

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
  assign read_aligned = read_address[WORD_LSB-1:0] == '0;
  assign read_in_stage = read_aligned && read_address[AXI_ADDR_W-1:BLOCK_LSB] == BLOCK_STAGE;
  assign read_in_readback = read_aligned && read_address[AXI_ADDR_W-1:BLOCK_LSB] == BLOCK_READ;
  assign read_word = read_address[WORD_LSB+:WORD_SELECT_W];

  always_comb begin
    read_ok = 1'b1;
    read_value = '0;
    unique case (read_address)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = BUILD_VALUE;
      ADDR_STATUS: read_value = AXI_DATA_W'({cmd_pending, cmd_busy});
      ADDR_COMMAND: read_value = command_word(command);
      ADDR_ERROR_COUNT: read_value = error_count;
      ADDR_GLOBAL_DEFAULT: read_value = AXI_DATA_W'(global_default);
      default: begin
        if (read_in_stage) begin
          read_value = stage_words[read_word];
        end else if (read_in_readback) begin
          read_value = read_words[read_word];
        end else begin
          read_ok = 1'b0;
        end
      end
    endcase
  end

  // ERROR COUNT
  // A key counted in the clearing cycle is counted after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_count <= '0;
    else if (write_error_count) error_count <= AXI_DATA_W'(ing_csr_error);
    else if (ing_csr_error && error_count != '1) error_count <= error_count + 1'b1;
  end

  // GLOBAL DEFAULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) global_default <= '0;
    else if (write_global_default) global_default <= write_data[RESULT_W-1:0];
  end

  assign csr_res_global_default = global_default;

  // STAGING REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_words <= '0;
    else if (write_stage) stage_words[write_word] <= write_data;
  end

  // COMMAND IN FLIGHT
  // Busy runs from acceptance to completion, pending from acceptance to the
  // slot grant. The entry copy is loaded only when nothing is in flight, so
  // it stays fixed for every unit that reads it at its home stage.
  always_comb begin
    completion_done = 1'b0;
    completion_data = '0;
    for (int code = 0; code < TABLES; code++) begin
      completion_done |= units_csr_completion[code].done;
      if (units_csr_completion[code].done) begin
        completion_data |= units_csr_completion[code].data;
      end
    end
  end

  assign command_done = cmd_busy && !cmd_pending && completion_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
      cmd_pending <= 1'b0;
    end else begin
      if (command_accept) cmd_busy <= 1'b1;
      else if (command_done) cmd_busy <= 1'b0;

      if (command_accept) cmd_pending <= 1'b1;
      else if (ing_csr_grant) cmd_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command <= '0;
    else if (command_accept) command <= command_written;
  end

  // The entry copy is the write data of every table and has no reset, so that
  // a reset in a write cycle does not change the data under the write.
  always_ff @(posedge clk) begin
    if (command_accept) csr_units_data <= stage_words;
  end

  assign csr_ing_pending = cmd_pending;
  assign csr_ing_command = command;

  // READBACK REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_words <= '0;
    else if (command_done && command.read) read_words <= completion_data;
  end

endmodule
