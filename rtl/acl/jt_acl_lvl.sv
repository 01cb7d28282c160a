// ACL tree level, or the root at level 0: memory, bit gather and child address.
module jt_acl_lvl
  import jt_acl_pkg::*;
#(
    parameter int LEVEL      = 1,
    parameter int LEVELS     = 4,
    parameter int NUM_LISTS  = 256,
    parameter int LEVEL_SIZE = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // HOME STAGE
    // The root starts the walk and does not read the one it is given, and a
    // command entry is wider than any tree entry.
    input slot_t               up_lvl_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_t               up_lvl_walk,
    input logic  [STAGE_W-1:0] csr_lvl_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOME + 4
    output slot_t                 lvl_down_slot,
    output walk_t                 lvl_down_walk,
    output logic  [MAX_SPILL-1:0] lvl_spl_mask,

    output completion_t lvl_csr_completion
);

  localparam bit IS_ROOT = LEVEL == 0;
  localparam int DEPTH = IS_ROOT ? NUM_LISTS : LEVEL_SIZE;
  localparam int WORD_W = IS_ROOT ? ROOT_RAM_W : NODE_W;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam logic [BASE_W-1:0] CHILD_MASK = BASE_W'(LEVEL_SIZE - 1);
  localparam int PADDED_KEY_W = 2 ** POSITION_W;
  localparam table_e TABLE = table_e'(LEVEL);

  if (LEVEL < 0 || LEVEL > LEVELS || LEVELS > MAX_LEVELS) begin : g_bad_level
    $error("jt_acl_lvl: LEVEL %0d outside the root and %0d levels", LEVEL, LEVELS);
  end

  logic                          lookup;
  logic                          command;
  logic                          command_write;
  logic                          lookup_read;
  logic                          command_read;
  logic                          ram_read;
  logic                          ram_write;
  logic     [     ADDRESS_W-1:0] lookup_address;
  logic     [     ADDRESS_W-1:0] ram_address;
  logic     [        WORD_W-1:0] ram_read_data;
  slot_t                         slot_r1;
  slot_t                         slot_r2;
  slot_t                         slot_r3;
  logic                          lookup_read_r1;
  logic                          lookup_read_r2;
  logic                          lookup_read_r3;
  logic                          command_read_r1;
  logic                          command_read_r2;
  logic                          command_read_r3;
  node_t                         read_node;
  logic     [  PADDED_KEY_W-1:0] padded_key;
  logic     [    GATHER_MAX-1:0] gathered;
  logic     [        BASE_W-1:0] child_sum;
  logic     [        BASE_W-1:0] child_address;
  walk_t                         walk_next;
  logic                          read_done;
  logic     [SLOT_W-1:COMMAND_W] down_control;  // the fields above the command
  command_t                      down_command;

  // HOME STAGE
  assign lookup = up_lvl_slot.kind == SLOT_LOOKUP;
  assign command = up_lvl_slot.kind == SLOT_COMMAND && up_lvl_slot.command.target == TABLE;
  assign command_read = command && up_lvl_slot.command.read;
  assign command_write = command && !up_lvl_slot.command.read && !down_acl_hold;

  assign ram_read = lookup_read || command_read;
  assign ram_write = command_write;
  assign ram_address = lookup ? lookup_address : up_lvl_slot.command.index[ADDRESS_W-1:0];

  jt_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_memory (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (down_acl_hold),
      .read_enable (ram_read),
      .write_enable(ram_write),
      .address     (ram_address),
      .write_data  (csr_lvl_data[WORD_W-1:0]),
      .read_data   (ram_read_data)
  );

  // HOME + 1 TO HOME + 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_r1         <= '0;
      slot_r2         <= '0;
      slot_r3         <= '0;
      lookup_read_r1  <= 1'b0;
      lookup_read_r2  <= 1'b0;
      lookup_read_r3  <= 1'b0;
      command_read_r1 <= 1'b0;
      command_read_r2 <= 1'b0;
      command_read_r3 <= 1'b0;
    end else if (!down_acl_hold) begin
      slot_r1         <= up_lvl_slot;
      slot_r2         <= slot_r1;
      slot_r3         <= slot_r2;
      lookup_read_r1  <= lookup_read;
      lookup_read_r2  <= lookup_read_r1;
      lookup_read_r3  <= lookup_read_r2;
      command_read_r1 <= command_read;
      command_read_r2 <= command_read_r1;
      command_read_r3 <= command_read_r2;
    end
  end

  // GATHER AND CHILD ADDRESS
  // Both the root word and a level word hold the node in their low bits.
  // Positions 104 to 127 land on the zero padding of the key.
  assign read_node  = node_t'(ram_read_data[NODE_W-1:0]);
  assign padded_key = PADDED_KEY_W'(slot_r3.key);

  for (genvar bit_index = 0; bit_index < GATHER_MAX; bit_index++) begin : g_gather
    assign gathered[bit_index] = read_node.count > COUNT_W'(bit_index) &&
        padded_key[read_node.positions[bit_index]];
  end

  assign child_sum = read_node.base + BASE_W'(gathered);
  assign child_address = read_node.kind == KIND_NODE ? child_sum & CHILD_MASK : '0;

  if (IS_ROOT) begin : g_root
    logic  [NUM_LISTS-1:0] list_enable;
    logic                  enable;
    logic                  enable_r1;
    logic                  enable_r2;
    logic                  enable_r3;
    logic                  list_live;
    root_t                 root_entry;
    logic  [MAX_SPILL-1:0] spill_mask_next;

    // An out-of-range list reads nothing. A disabled list is read, and the
    // word is dropped at home + 3.
    assign lookup_address = up_lvl_slot.list[ADDRESS_W-1:0];
    assign lookup_read = lookup && !up_lvl_slot.list_error;
    assign enable = list_enable[ram_address];

    // LIST ENABLES
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_enable <= '0;
      end else if (command_write) begin
        list_enable[ram_address] <= csr_lvl_data[ROOT_RAM_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_r1 <= 1'b0;
        enable_r2 <= 1'b0;
        enable_r3 <= 1'b0;
      end else if (!down_acl_hold) begin
        enable_r1 <= enable;
        enable_r2 <= enable_r1;
        enable_r3 <= enable_r2;
      end
    end

    // ENTRY CHOICE
    assign root_entry = {enable_r3, ram_read_data};
    assign list_live  = lookup_read_r3 && enable_r3;

    always_comb begin
      walk_next = '0;
      spill_mask_next = '0;
      if (list_live) begin
        walk_next.default_result = root_entry.default_result;
        walk_next.entry = root_entry.node;
        walk_next.child = child_address;
        spill_mask_next = root_entry.spill_mask;
      end else if (slot_r3.kind == SLOT_LOOKUP) begin
        walk_next.use_global = 1'b1;
      end
    end

    // SPILL MASK
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lvl_spl_mask <= '0;
      end else if (!down_acl_hold) begin
        lvl_spl_mask <= spill_mask_next;
      end
    end

    assign lvl_csr_completion.data = command_read_r3 ? STAGE_W'(root_entry) : '0;

  end else begin : g_level
    walk_t walk_r1;
    walk_t walk_r2;
    walk_t walk_r3;

    assign lookup_address = up_lvl_walk.child[ADDRESS_W-1:0];
    assign lookup_read = lookup && up_lvl_walk.entry.kind == KIND_NODE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_r1 <= '0;
        walk_r2 <= '0;
        walk_r3 <= '0;
      end else if (!down_acl_hold) begin
        walk_r1 <= up_lvl_walk;
        walk_r2 <= walk_r1;
        walk_r3 <= walk_r2;
      end
    end

    // ENTRY CHOICE
    always_comb begin
      walk_next = walk_r3;
      if (lookup_read_r3) begin
        walk_next.entry = read_node;
        walk_next.child = child_address;
      end
    end

    assign lvl_spl_mask = '0;
    assign lvl_csr_completion.data = command_read_r3 ? STAGE_W'(ram_read_data) : '0;
  end

  // HOME + 4
  // The output slot is the home stage of the next level, of the spill or of
  // the bucket. Its command has no reset, because it gives those tables their
  // write address and, with the slot kind, their write enables. A reset then
  // changes only the kind, so an enable can fall but never rise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_control  <= '0;
      lvl_down_walk <= '0;
    end else if (!down_acl_hold) begin
      down_control  <= slot_r3[SLOT_W-1:COMMAND_W];
      lvl_down_walk <= walk_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!down_acl_hold) begin
      down_command <= slot_r3.command;
    end
  end

  assign lvl_down_slot = {down_control, down_command};

  // COMPLETION
  // A write completes at the home stage, a read when its word is out. The
  // data is left ungated by the hold to keep the hold's fan-out down.
  assign read_done = command_read_r3 && !down_acl_hold;
  assign lvl_csr_completion.done = command_write || read_done;

endmodule
