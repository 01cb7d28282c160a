// Profile, state and counter memories with their read pipelines and the init pass.
module jt_mem
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    // PROFILE AND STATE ACCESS
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and the address bits of the meter are used.
    input op_t ing_mem_op_r0,
    // verilator lint_on UNUSEDSIGNAL
    input profile_t csr_mem_new_profile,

    // INIT
    input logic               csr_mem_init_start,
    input logic [STAMP_W-1:0] csr_mem_time,

    // STATE WRITE
    // verilator lint_off UNUSEDSIGNAL
    // The write needs the valid bit, the address bits of the meter and the state.
    input result_t dec_mem_write_r9,
    // verilator lint_on UNUSEDSIGNAL

    // COUNTER ACCESS
    input logic cnt_mem_read_valid_r10,
    // verilator lint_off UNUSEDSIGNAL
    // Meters beyond the table are refused upstream, so the upper index bits are unused.
    input logic [INDEX_W-1:0] cnt_mem_read_meter_r10,
    input logic cnt_mem_write_valid_r14,
    input logic [INDEX_W-1:0] cnt_mem_write_meter_r14,
    // verilator lint_on UNUSEDSIGNAL
    input count_row_t cnt_mem_write_row_r14,

    // READ DATA
    output profile_t     mem_profile_r3,
    output meter_state_t mem_haz_state_r3,
    output count_row_t   mem_cnt_row_r13,
    output logic         mem_init_busy
);

  localparam int ADDR_W = $clog2(NUM_METERS);

  logic         [   ADDR_W-1:0] meter_address_r0;
  logic                         profile_read_r0;
  logic                         profile_commit;
  logic                         state_read_r0;
  logic                         state_op_write;
  logic                         count_op_write;

  logic         [   ADDR_W-1:0] init_address;
  logic                         init_last;
  logic                         init_armed_r;  // a clock has passed since reset
  logic                         init_write;
  meter_state_t                 init_state;

  logic                         profile_write;
  logic         [   ADDR_W-1:0] profile_address;
  logic         [PROFILE_W-1:0] profile_write_data;
  logic                         state_write;
  logic         [   ADDR_W-1:0] state_write_address;
  meter_state_t                 state_write_data;
  logic                         count_write;
  logic         [   ADDR_W-1:0] count_write_address;
  count_row_t                   count_write_data;

  // OP REQUESTS
  assign meter_address_r0 = ing_mem_op_r0.meter[ADDR_W-1:0];
  assign profile_read_r0  = ing_mem_op_r0.kind inside {OP_PACKET, OP_SWEEP, OP_SNAPSHOT};
  assign profile_commit   = (ing_mem_op_r0.kind == OP_COMMIT) && !hold;
  assign state_read_r0    = is_state_op(ing_mem_op_r0.kind);
  assign state_op_write   = dec_mem_write_r9.valid && !hold;
  assign count_op_write   = cnt_mem_write_valid_r14 && !hold;

  // INIT PASS
  // The pass writes one word per clock through holds, so its counter has no
  // stage enable.
  // The pass waits one clock after reset so that no macro is written while the
  // reset is still asserted.
  assign init_last  = init_address == ADDR_W'(NUM_METERS - 1);
  assign init_write = mem_init_busy && init_armed_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_armed_r <= 1'b0;
    end else begin
      init_armed_r <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_init_busy <= 1'b1;
      init_address  <= '0;
    end else if (csr_mem_init_start) begin
      mem_init_busy <= 1'b1;
      init_address  <= '0;
    end else if (init_write) begin
      mem_init_busy <= !init_last;
      init_address  <= init_last ? '0 : init_address + 1'b1;
    end
  end

  assign init_state = '{committed: '0, excess: '0, stamp: csr_mem_time};

  // WRITE PORT SOURCES
  assign profile_write = init_write || profile_commit;
  assign profile_address = mem_init_busy ? init_address : meter_address_r0;
  assign profile_write_data = mem_init_busy ? '0 : csr_mem_new_profile;

  assign state_write = init_write || state_op_write;
  assign state_write_address = mem_init_busy ? init_address : dec_mem_write_r9.op.meter[ADDR_W-1:0];
  assign state_write_data = mem_init_busy ? init_state : dec_mem_write_r9.state;

  assign count_write = init_write || count_op_write;
  assign count_write_address = mem_init_busy ? init_address : cnt_mem_write_meter_r14[ADDR_W-1:0];
  assign count_write_data = mem_init_busy ? '0 : cnt_mem_write_row_r14;

  // PROFILE MEMORY
  jt_ram_1rw #(
      .DEPTH(NUM_METERS),
      .WIDTH(PROFILE_W)
  ) u_profile_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (hold),
      .read_enable (profile_read_r0),
      .write_enable(profile_write),
      .address     (profile_address),
      .write_data  (profile_write_data),
      .read_data   (mem_profile_r3)
  );

  // STATE MEMORY
  jt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (hold),
      .read_enable  (state_read_r0),
      .read_address (meter_address_r0),
      .read_data    (mem_haz_state_r3),
      .write_enable (state_write),
      .write_address(state_write_address),
      .write_data   (state_write_data)
  );

  // COUNTER MEMORY
  jt_ram_1r1w #(
      .DEPTH(NUM_METERS),
      .WIDTH(COUNT_ROW_W)
  ) u_count_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (hold),
      .read_enable  (cnt_mem_read_valid_r10),
      .read_address (cnt_mem_read_meter_r10[ADDR_W-1:0]),
      .read_data    (mem_cnt_row_r13),
      .write_enable (count_write),
      .write_address(count_write_address),
      .write_data   (count_write_data)
  );

endmodule
