// Queue and node profile and TAT memories, head lengths and the init pass.
module jt_shp_mem
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic clk,
    input logic rst_n,

    // OPS
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t      sel_mem_op_s1,           // refill and stamp belong to the update pipeline
    /* verilator lint_on UNUSEDSIGNAL */
    input profile_t csr_mem_commit_profile,

    // HEAD LENGTHS
    input logic                hin_mem_length_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ QUEUE_W-1:0] hin_mem_length_queue,  // upper bits are zero in small builds
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LENGTH_W-1:0] hin_mem_length,

    // WRITE-BACK
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t upd_mem_queue_wb,  // the TAT and its index only
    input writeback_t upd_mem_node_wb,
    /* verilator lint_on UNUSEDSIGNAL */

    // READ DATA
    output logic        [LENGTH_W-1:0] mem_upd_length_r4,
    output profile_t                   mem_upd_queue_profile_r4,
    output logic signed [   TAT_W-1:0] mem_upd_queue_tat_r4,
    output profile_t                   mem_upd_node_profile_r4,
    output logic signed [   TAT_W-1:0] mem_upd_node_tat_r4,

    output logic mem_init_busy
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int QUEUE_ADDR_W = index_bits(NUM_QUEUES);
  localparam int NODE_ADDR_W = index_bits(NUM_NODES);

  // INIT PASS
  logic [QUEUE_ADDR_W-1:0] init_address;
  logic                    queue_init_write;
  logic                    node_init_write;

  // OP DECODE
  logic                    dequeue_s1;
  logic                    queue_op_s1;
  logic                    node_op_s1;
  logic [QUEUE_ADDR_W-1:0] queue_address_s1;
  logic [ NODE_ADDR_W-1:0] node_address_s1;
  logic                    queue_read_s1;
  logic                    node_read_s1;
  logic                    queue_commit_s1;
  logic                    node_commit_s1;

  // WRITE PORTS
  logic                    queue_profile_write;
  logic [QUEUE_ADDR_W-1:0] queue_profile_address;
  profile_t                queue_profile_data;
  logic                    queue_tat_write;
  logic [QUEUE_ADDR_W-1:0] queue_tat_address;
  logic [       TAT_W-1:0] queue_tat_data;
  logic                    node_profile_write;
  logic [ NODE_ADDR_W-1:0] node_profile_address;
  profile_t                node_profile_data;
  logic                    node_tat_write;
  logic [ NODE_ADDR_W-1:0] node_tat_address;
  logic [       TAT_W-1:0] node_tat_data;

  // READ DATA
  logic [   PROFILE_W-1:0] queue_profile_word;
  logic [       TAT_W-1:0] queue_tat_word;
  logic [   PROFILE_W-1:0] node_profile_word;
  logic [       TAT_W-1:0] node_tat_word;

  // INIT PASS
  // Every profile and TAT word is zeroed once after reset. The node words
  // are done within the first NUM_NODES clocks of the queue pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_init_busy <= 1'b1;
      init_address  <= '0;
    end else if (mem_init_busy) begin
      init_address <= init_address + 1'b1;
      if (init_address == QUEUE_ADDR_W'(NUM_QUEUES - 1)) begin
        mem_init_busy <= 1'b0;
      end
    end
  end

  assign queue_init_write = mem_init_busy;
  assign node_init_write  = mem_init_busy && init_address < QUEUE_ADDR_W'(NUM_NODES);

  // OP DECODE
  // A node op is addressed by the node field, a queue op by the queue field.
  assign dequeue_s1 = sel_mem_op_s1.kind == OP_DEQUEUE;
  assign queue_op_s1 = sel_mem_op_s1.kind inside {OP_COMMIT, OP_READ} &&
      sel_mem_op_s1.target == TARGET_QUEUE;
  assign node_op_s1 = sel_mem_op_s1.kind inside {OP_COMMIT, OP_READ} &&
      sel_mem_op_s1.target == TARGET_NODE;

  assign queue_address_s1 = QUEUE_ADDR_W'(sel_mem_op_s1.queue);
  assign node_address_s1 = NODE_ADDR_W'(sel_mem_op_s1.node);
  assign queue_read_s1 = dequeue_s1 || queue_op_s1;
  assign node_read_s1 = dequeue_s1 || node_op_s1;
  assign queue_commit_s1 = queue_op_s1 && sel_mem_op_s1.kind == OP_COMMIT;
  assign node_commit_s1 = node_op_s1 && sel_mem_op_s1.kind == OP_COMMIT;

  // WRITE PORTS
  // Init owns every write port while it runs, because no op is selected
  // before it ends.
  assign queue_profile_write = queue_init_write || queue_commit_s1;
  assign queue_profile_address = queue_init_write ? init_address : queue_address_s1;
  assign queue_profile_data = queue_init_write ? '0 : csr_mem_commit_profile;

  assign queue_tat_write = queue_init_write || upd_mem_queue_wb.valid;
  assign queue_tat_address = queue_init_write ? init_address :
      QUEUE_ADDR_W'(upd_mem_queue_wb.index);
  assign queue_tat_data = queue_init_write ? '0 : upd_mem_queue_wb.tat;

  assign node_profile_write = node_init_write || node_commit_s1;
  assign node_profile_address = node_init_write ? NODE_ADDR_W'(init_address) : node_address_s1;
  assign node_profile_data = node_init_write ? '0 : csr_mem_commit_profile;

  assign node_tat_write = node_init_write || upd_mem_node_wb.valid;
  assign node_tat_address = node_init_write ? NODE_ADDR_W'(init_address) :
      NODE_ADDR_W'(upd_mem_node_wb.index);
  assign node_tat_data = node_init_write ? '0 : upd_mem_node_wb.tat;

  // HEAD LENGTHS
  jt_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(LENGTH_W)
  ) u_length (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (1'b0),
      .read_enable  (dequeue_s1),
      .read_address (queue_address_s1),
      .read_data    (mem_upd_length_r4),
      .write_enable (hin_mem_length_write),
      .write_address(QUEUE_ADDR_W'(hin_mem_length_queue)),
      .write_data   (hin_mem_length)
  );

  // QUEUE PROFILES
  jt_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PROFILE_W)
  ) u_queue_profile (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (1'b0),
      .read_enable  (queue_read_s1),
      .read_address (queue_address_s1),
      .read_data    (queue_profile_word),
      .write_enable (queue_profile_write),
      .write_address(queue_profile_address),
      .write_data   (queue_profile_data)
  );

  // QUEUE TATS
  jt_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(TAT_W)
  ) u_queue_tat (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (1'b0),
      .read_enable  (queue_read_s1),
      .read_address (queue_address_s1),
      .read_data    (queue_tat_word),
      .write_enable (queue_tat_write),
      .write_address(queue_tat_address),
      .write_data   (queue_tat_data)
  );

  // NODE PROFILES
  jt_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(PROFILE_W)
  ) u_node_profile (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (1'b0),
      .read_enable  (node_read_s1),
      .read_address (node_address_s1),
      .read_data    (node_profile_word),
      .write_enable (node_profile_write),
      .write_address(node_profile_address),
      .write_data   (node_profile_data)
  );

  // NODE TATS
  jt_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(TAT_W)
  ) u_node_tat (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (1'b0),
      .read_enable  (node_read_s1),
      .read_address (node_address_s1),
      .read_data    (node_tat_word),
      .write_enable (node_tat_write),
      .write_address(node_tat_address),
      .write_data   (node_tat_data)
  );

  // READ DATA
  assign mem_upd_queue_profile_r4 = profile_t'(queue_profile_word);
  assign mem_upd_queue_tat_r4 = $signed(queue_tat_word);
  assign mem_upd_node_profile_r4 = profile_t'(node_profile_word);
  assign mem_upd_node_tat_r4 = $signed(node_tat_word);

endmodule
