// One-read one-write RAM: flops up to 4,096 bits, fakeregfile_64x64 banks above.
module jt_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    // READ
    input  logic                     read_enable,   // taken in unheld cycles only
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,     // three unheld edges after the read

    // WRITE
    // The caller qualifies op writes with the hold. Init writes go through holds.
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic [        WIDTH-1:0] write_data
);

  localparam int FLOP_LIMIT = 4096;

  logic read_fire;
  logic read_valid_r1;
  logic read_valid_r2;

  assign read_fire = read_enable && !hold;

  // READ VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r1 <= 1'b0;
      read_valid_r2 <= 1'b0;
    end else if (!hold) begin
      read_valid_r1 <= read_enable;
      read_valid_r2 <= read_valid_r1;
    end
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] memory       [DEPTH];
    logic [WIDTH-1:0] read_data_r1;
    logic [WIDTH-1:0] read_data_r2;

    // ARRAY
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    // READ PIPELINE
    // The word is taken at the read edge, so a write of the same address at
    // that edge is not seen, as in the macro.
    always_ff @(posedge clk) begin
      if (read_fire) begin
        read_data_r1 <= memory[read_address];
      end
      if (!hold && read_valid_r1) begin
        read_data_r2 <= read_data_r1;
      end
      if (!hold && read_valid_r2) begin
        read_data <= read_data_r2;
      end
    end

  end else begin : g_macros
    localparam int MACRO_DEPTH = 64;
    localparam int MACRO_WIDTH = 64;
    localparam int ROW_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_BITS = $clog2(BANKS);
    localparam int LINE_W = COLUMNS * MACRO_WIDTH;

    logic [ ROW_W-1:0] read_row;
    logic [ ROW_W-1:0] write_row;
    logic [LINE_W-1:0] write_line;
    logic [ BANKS-1:0] bank_read;
    logic [ BANKS-1:0] bank_write;
    logic [LINE_W-1:0] bank_line  [BANKS];

    assign read_row   = ROW_W'(read_address);
    assign write_row  = ROW_W'(write_address);
    assign write_line = LINE_W'(write_data);

    // READ CAPTURE
    // The word is caught at the edge after the read whatever the hold, because
    // the macro output is good only in that cycle. The next stage takes the
    // macro output at that edge and the caught word at a later one.
    logic read_last;  // the last edge was a read

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_last <= 1'b0;
      end else begin
        read_last <= read_fire;
      end
    end

    // MACRO ARRAY
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_read[bank]),
            .raddr_in (read_row),
            .rdata_out(bank_line[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_write[bank]),
            .waddr_in (write_row),
            .wdata_in (write_line[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    if (BANK_BITS == 0) begin : g_one_bank
      logic [WIDTH-1:0] captured_line;
      logic [WIDTH-1:0] line_r1;
      logic [WIDTH-1:0] line_r2;

      assign bank_read  = read_fire;
      assign bank_write = write_enable;

      always_ff @(posedge clk) begin
        if (read_last) begin
          captured_line <= WIDTH'(bank_line[0]);
        end
      end

      assign line_r1 = read_last ? WIDTH'(bank_line[0]) : captured_line;

      // READ PIPELINE
      always_ff @(posedge clk) begin
        if (!hold && read_valid_r1) begin
          line_r2 <= line_r1;
        end
        if (!hold && read_valid_r2) begin
          read_data <= line_r2;
        end
      end

    end else begin : g_banks
      localparam int FIRST_BITS = (BANK_BITS + 1) / 2;
      localparam int SECOND_BITS = BANK_BITS - FIRST_BITS;
      localparam int GROUP_SIZE = 1 << FIRST_BITS;
      localparam int GROUPS = 1 << SECOND_BITS;

      logic [BANK_BITS-1:0] read_bank;
      logic [BANK_BITS-1:0] write_bank;
      logic [BANK_BITS-1:0] read_bank_r1;
      logic [    WIDTH-1:0] group_line    [GROUPS];
      logic [    WIDTH-1:0] group_line_r1 [GROUPS];
      logic [    WIDTH-1:0] group_line_r2 [GROUPS];
      logic [    WIDTH-1:0] selected_line;

      // BANK DECODE
      assign read_bank  = read_address[ROW_W+:BANK_BITS];
      assign write_bank = write_address[ROW_W+:BANK_BITS];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode
        assign bank_read[bank]  = read_fire && (read_bank == BANK_BITS'(bank));
        assign bank_write[bank] = write_enable && (write_bank == BANK_BITS'(bank));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_bank_r1 <= '0;
        end else if (read_fire) begin
          read_bank_r1 <= read_bank;
        end
      end

      // FIRST MUX LEVEL
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [LINE_W-1:0] member_line  [GROUP_SIZE];
        logic [ WIDTH-1:0] captured_line;

        for (genvar member = 0; member < GROUP_SIZE; member++) begin : g_member
          if (group * GROUP_SIZE + member < BANKS) begin : g_used
            assign member_line[member] = bank_line[group*GROUP_SIZE+member];
          end else begin : g_pad
            assign member_line[member] = '0;
          end
        end

        assign group_line[group] = WIDTH'(member_line[read_bank_r1[FIRST_BITS-1:0]]);

        always_ff @(posedge clk) begin
          if (read_last) begin
            captured_line <= group_line[group];
          end
        end

        assign group_line_r1[group] = read_last ? group_line[group] : captured_line;
      end

      // SECOND MUX LEVEL
      if (SECOND_BITS > 0) begin : g_second
        logic [SECOND_BITS-1:0] read_group_r2;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_group_r2 <= '0;
          end else if (!hold && read_valid_r1) begin
            read_group_r2 <= read_bank_r1[BANK_BITS-1:FIRST_BITS];
          end
        end

        assign selected_line = group_line_r2[read_group_r2];
      end else begin : g_first_only
        assign selected_line = group_line_r2[0];
      end

      // READ PIPELINE
      always_ff @(posedge clk) begin
        if (!hold && read_valid_r1) begin
          group_line_r2 <= group_line_r1;
        end
        if (!hold && read_valid_r2) begin
          read_data <= selected_line;
        end
      end
    end
  end

endmodule
