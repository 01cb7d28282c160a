// One-read one-write RAM with a one-cycle read: flops up to 4,096 bits, fakeregfile_64x64 rows above.
module jt_shp_ram_fast #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16
) (
    input logic clk,
    // The flop build has no control state.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // READ
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,     // next cycle, held until the next read

    // WRITE
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic [        WIDTH-1:0] write_data,
    input logic [        WIDTH-1:0] write_mask
);

  localparam int FLOP_LIMIT = 4096;
  localparam int ADDRESS_W = $clog2(DEPTH);

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // ARRAY
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= (memory[write_address] & ~write_mask) | (write_data & write_mask);
      end
    end

    // READ
    // A write to the address read at the same edge is not seen, as in the macro.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end

  end else begin : g_macros
    localparam int MACRO_DEPTH = 64;
    localparam int MACRO_WIDTH = 64;
    localparam int ROW_W = $clog2(MACRO_DEPTH);

    // Entries are packed a power of two to a row, so that the row and the
    // place in it are bit fields of the address.
    localparam int PLACE_BITS = $clog2(MACRO_WIDTH / WIDTH + 1) - 1;
    localparam int PLACES = 1 << PLACE_BITS;
    localparam int ROWS = (DEPTH + PLACES - 1) / PLACES;
    localparam int BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int LINE_ADDRESS_W = ADDRESS_W - PLACE_BITS;

    logic [LINE_ADDRESS_W-1:0] read_line;
    logic [LINE_ADDRESS_W-1:0] write_line;
    logic [     BANK_BITS-1:0] read_bank;
    logic [     BANK_BITS-1:0] write_bank;
    logic [     BANK_BITS-1:0] read_bank_r;
    logic [MACRO_WIDTH-1:0]    write_word;
    logic [MACRO_WIDTH-1:0]    write_word_mask;
    logic [MACRO_WIDTH-1:0]    bank_word        [BANKS];
    logic [MACRO_WIDTH-1:0]    read_word;
    logic [      WIDTH-1:0]    macro_data;
    logic [      WIDTH-1:0]    captured_data;
    logic                      read_last;      // the last edge was a read
    logic [         BANKS-1:0] bank_read;
    logic [         BANKS-1:0] bank_write;

    if (WIDTH > MACRO_WIDTH) begin : g_too_wide
      $error("jt_shp_ram_fast: %0d bits a word do not fit a macro row", WIDTH);
    end

    assign read_line  = read_address[ADDRESS_W-1:PLACE_BITS];
    assign write_line = write_address[ADDRESS_W-1:PLACE_BITS];
    assign read_bank  = BANK_BITS'(read_line >> ROW_W);
    assign write_bank = BANK_BITS'(write_line >> ROW_W);

    // WRITE PLACEMENT
    if (PLACE_BITS > 0) begin : g_packed
      logic [PLACE_BITS-1:0] write_place;
      logic [PLACE_BITS-1:0] read_place_r;

      assign write_place = write_address[PLACE_BITS-1:0];

      always_comb begin
        write_word      = '0;
        write_word_mask = '0;
        for (int place = 0; place < PLACES; place++) begin
          if (write_place == PLACE_BITS'(place)) begin
            write_word[place*WIDTH+:WIDTH]      = write_data;
            write_word_mask[place*WIDTH+:WIDTH] = write_mask;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_place_r <= '0;
        end else if (read_enable) begin
          read_place_r <= read_address[PLACE_BITS-1:0];
        end
      end

      always_comb begin
        macro_data = '0;
        for (int place = 0; place < PLACES; place++) begin
          if (read_place_r == PLACE_BITS'(place)) begin
            macro_data = read_word[place*WIDTH+:WIDTH];
          end
        end
      end

    end else begin : g_whole
      assign write_word      = MACRO_WIDTH'(write_data);
      assign write_word_mask = MACRO_WIDTH'(write_mask);
      assign macro_data      = read_word[WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_read[bank]  = read_enable && (BANKS == 1 || read_bank == BANK_BITS'(bank));
      assign bank_write[bank] = write_enable && (BANKS == 1 || write_bank == BANK_BITS'(bank));

      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (bank_read[bank]),
          .raddr_in (read_line[ROW_W-1:0]),
          .rdata_out(bank_word[bank]),
          .wclk     (clk),
          .wen_in   (bank_write[bank]),
          .waddr_in (write_line[ROW_W-1:0]),
          .wdata_in (write_word),
          .wmask_in (write_word_mask)
      );
    end

    // BANK SELECT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_r <= '0;
      end else if (read_enable) begin
        read_bank_r <= read_bank;
      end
    end

    always_comb begin
      read_word = bank_word[0];
      for (int bank = 1; bank < BANKS; bank++) begin
        if (read_bank_r == BANK_BITS'(bank)) begin
          read_word = bank_word[bank];
        end
      end
    end

    // READ CAPTURE
    // The walkers use a word for as long as a visit waits, but the macro
    // output is good only in the cycle after the read. So the word is caught
    // at the edge after the read, and read_data gives the macro output in
    // that cycle and the caught word after it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_last <= 1'b0;
      end else begin
        read_last <= read_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_last) begin
        captured_data <= macro_data;
      end
    end

    assign read_data = read_last ? macro_data : captured_data;
  end

endmodule
