// Assertions for an ACL tree level or the root: slot delay, memory access and completion.
// Whole slots and walks are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_lvl_checker
  import jt_acl_pkg::*;
#(
    parameter int LEVEL      = 1,
    parameter int NUM_LISTS  = 256,
    parameter int LEVEL_SIZE = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    input slot_t               up_lvl_slot,
    input walk_t               up_lvl_walk,
    input logic  [STAGE_W-1:0] csr_lvl_data,

    input slot_t                       lvl_down_slot,
    input walk_t                       lvl_down_walk,
    input logic        [MAX_SPILL-1:0] lvl_spl_mask,
    input completion_t                 lvl_csr_completion,

    // Memory port
    input logic                                                   ram_read,
    input logic                                                   ram_write,
    input logic [$clog2(LEVEL == 0 ? NUM_LISTS : LEVEL_SIZE)-1:0] ram_address
);

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  localparam bit IS_ROOT = LEVEL == 0;
  localparam table_e TABLE = table_e'(LEVEL);
  localparam int WORD_W = IS_ROOT ? ROOT_W : NODE_W;
  localparam int MEMORY_W = IS_ROOT ? ROOT_RAM_W : NODE_W;
  localparam int ADDRESS_W = $clog2(IS_ROOT ? NUM_LISTS : LEVEL_SIZE);
  localparam int SHADOW_LAST = LEVEL_STAGES;

  // SLOT SHADOW
  // Entry k holds the slot that was at the home stage k unheld edges ago.
  slot_t                    shadow_r       [1:SHADOW_LAST];
  command_t                 down_command;
  logic                     held_r;
  slot_t                    down_slot_r;
  walk_t                    down_walk_r;
  logic     [MAX_SPILL-1:0] spill_mask_r;
  logic                     home_lookup;
  logic                     home_command;
  logic                     lookup_due;
  logic                     write_due;
  logic                     read_due;
  logic     [ADDRESS_W-1:0] lookup_address;
  int                       commands_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= SHADOW_LAST; stage++) begin
        shadow_r[stage] <= '0;
      end
    end else if (!down_acl_hold) begin
      shadow_r[1] <= up_lvl_slot;
      for (int stage = 2; stage <= SHADOW_LAST; stage++) begin
        shadow_r[stage] <= shadow_r[stage-1];
      end
    end
  end

  // The unit's output command has no reset, so a reset leaves it as it was
  // until the next unheld edge.
  always_ff @(posedge clk) begin
    if (!down_acl_hold) begin
      down_command <= shadow_r[SHADOW_LAST-1].command;
    end
  end

  // OUTPUTS OF THE PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_r       <= 1'b0;
      down_slot_r  <= '0;
      down_walk_r  <= '0;
      spill_mask_r <= '0;
    end else begin
      held_r       <= down_acl_hold;
      down_slot_r  <= lvl_down_slot;
      down_walk_r  <= lvl_down_walk;
      spill_mask_r <= lvl_spl_mask;
    end
  end

  // HOME STAGE DUTIES
  assign home_lookup = up_lvl_slot.kind == SLOT_LOOKUP;
  assign home_command = up_lvl_slot.kind == SLOT_COMMAND && up_lvl_slot.command.target == TABLE;
  assign write_due = home_command && !up_lvl_slot.command.read && !down_acl_hold;
  assign read_due = shadow_r[3].kind == SLOT_COMMAND && shadow_r[3].command.target == TABLE &&
      shadow_r[3].command.read && !down_acl_hold;

  if (IS_ROOT) begin : g_root_due
    assign lookup_due = home_lookup && !up_lvl_slot.list_error;
    assign lookup_address = ADDRESS_W'(up_lvl_slot.list);
  end else begin : g_level_due
    assign lookup_due = home_lookup && up_lvl_walk.entry.kind == KIND_NODE;
    assign lookup_address = ADDRESS_W'(up_lvl_walk.child);
  end

  // A command of this table is open from the home stage until it completes.
  always_comb begin
    commands_open = int'(home_command);
    for (int stage = 1; stage < SHADOW_LAST; stage++) begin
      if (shadow_r[stage].kind == SLOT_COMMAND && shadow_r[stage].command.target == TABLE &&
          shadow_r[stage].command.read) begin
        commands_open++;
      end
    end
  end

  // SLOT DELAY
  a_slot_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_down_slot[SLOT_W-1:COMMAND_W] == shadow_r[SHADOW_LAST][SLOT_W-1:COMMAND_W] &&
      lvl_down_slot.command == down_command);

  a_kind_and_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_down_slot.kind == shadow_r[SHADOW_LAST].kind &&
      lvl_down_slot.tag == shadow_r[SHADOW_LAST].tag);

  a_hold_keeps_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_r |-> lvl_down_slot === down_slot_r && lvl_down_walk === down_walk_r &&
      lvl_spl_mask === spill_mask_r);

  // MEMORY ACCESS
  a_read_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> lookup_due || home_command && up_lvl_slot.command.read);

  a_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_due || home_command && up_lvl_slot.command.read |-> ram_read);

  a_lookup_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_due |-> ram_address == lookup_address);

  a_command_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_command |-> ram_address == ADDRESS_W'(up_lvl_slot.command.index));

  a_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> write_due);

  a_write_issued :
  assert property (@(posedge clk) disable iff (!rst_n) write_due |-> ram_write);

  a_no_write_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !down_acl_hold);

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write));

  // COMMANDS AND COMPLETION
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) commands_open <= 1);

  a_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_csr_completion.done == (write_due || read_due));

  a_write_completion_data :
  assert property (@(posedge clk) disable iff (!rst_n) write_due |-> lvl_csr_completion.data == '0);

  a_read_completion_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_due |-> lvl_csr_completion.data[STAGE_W-1:WORD_W] == '0);

  // WALK AND SPILL MASK
  a_spill_mask_lookup_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_down_slot.kind != SLOT_LOOKUP |-> lvl_spl_mask == '0);

  a_child_in_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_down_slot.kind == SLOT_LOOKUP && lvl_down_walk.entry.kind == KIND_NODE |->
      int'(lvl_down_walk.child) < LEVEL_SIZE);

  if (IS_ROOT) begin : g_root
    a_out_of_range_global :
    assert property (@(posedge clk) disable iff (!rst_n)
        lvl_down_slot.kind == SLOT_LOOKUP && lvl_down_slot.list_error |->
        lvl_down_walk.use_global && lvl_down_walk.entry.kind == KIND_EMPTY &&
        lvl_spl_mask == '0);

    a_global_without_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        lvl_down_walk.use_global |-> lvl_spl_mask == '0 &&
        lvl_down_walk.entry.kind == KIND_EMPTY);

    a_idle_walk_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        lvl_down_slot.kind != SLOT_LOOKUP |-> lvl_down_walk == '0);

    a_child_only_for_node :
    assert property (@(posedge clk) disable iff (!rst_n)
        lvl_down_walk.entry.kind != KIND_NODE |-> lvl_down_walk.child == '0);

    c_live_list :
    cover property (@(posedge clk) disable iff (!rst_n)
        lvl_down_slot.kind == SLOT_LOOKUP && !lvl_down_walk.use_global);

    c_disabled_list :
    cover property (@(posedge clk) disable iff (!rst_n)
        lvl_down_slot.kind == SLOT_LOOKUP && !lvl_down_slot.list_error &&
        lvl_down_walk.use_global);
  end else begin : g_level
    walk_t walk_shadow_r[1:SHADOW_LAST];
    logic  read_r       [1:SHADOW_LAST];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 1; stage <= SHADOW_LAST; stage++) begin
          walk_shadow_r[stage] <= '0;
          read_r[stage] <= 1'b0;
        end
      end else if (!down_acl_hold) begin
        walk_shadow_r[1] <= up_lvl_walk;
        read_r[1] <= lookup_due;
        for (int stage = 2; stage <= SHADOW_LAST; stage++) begin
          walk_shadow_r[stage] <= walk_shadow_r[stage-1];
          read_r[stage] <= read_r[stage-1];
        end
      end
    end

    a_no_spill_mask :
    assert property (@(posedge clk) disable iff (!rst_n) lvl_spl_mask == '0);

    a_walk_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        !read_r[SHADOW_LAST] |-> lvl_down_walk == walk_shadow_r[SHADOW_LAST]);

    a_read_keeps_default :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_r[SHADOW_LAST] |->
        lvl_down_walk.use_global == walk_shadow_r[SHADOW_LAST].use_global &&
        lvl_down_walk.default_result == walk_shadow_r[SHADOW_LAST].default_result);

    a_read_child_only_for_node :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_r[SHADOW_LAST] && lvl_down_walk.entry.kind != KIND_NODE |->
        lvl_down_walk.child == '0);

    c_leaf_passes :
    cover property (@(posedge clk) disable iff (!rst_n)
        lvl_down_slot.kind == SLOT_LOOKUP && !read_r[SHADOW_LAST] &&
        lvl_down_walk.entry.kind == KIND_LEAF);
  end

  // COVERAGE
  c_lookup_read :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_due && !down_acl_hold);

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_due);

  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_due);

  c_read_held_at_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      shadow_r[3].kind == SLOT_COMMAND && shadow_r[3].command.target == TABLE && down_acl_hold);

  // RESET IN A WRITE CYCLE
  jt_acl_write_checker #(
      .ADDRESS_W(ADDRESS_W),
      .DATA_W   (MEMORY_W),
      .DECODE_W (COMMAND_W)
  ) u_write_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_select(ram_write),
      .address     (ram_address),
      .write_data  (csr_lvl_data[MEMORY_W-1:0]),
      .decode      (up_lvl_slot.command)
  );

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acl_lvl jt_acl_lvl_checker #(
    .LEVEL     (LEVEL),
    .NUM_LISTS (NUM_LISTS),
    .LEVEL_SIZE(LEVEL_SIZE)
) u_lvl_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .down_acl_hold     (down_acl_hold),
    .up_lvl_slot       (up_lvl_slot),
    .up_lvl_walk       (up_lvl_walk),
    .csr_lvl_data      (csr_lvl_data),
    .lvl_down_slot     (lvl_down_slot),
    .lvl_down_walk     (lvl_down_walk),
    .lvl_spl_mask      (lvl_spl_mask),
    .lvl_csr_completion(lvl_csr_completion),
    .ram_read          (ram_read),
    .ram_write         (ram_write),
    .ram_address       (ram_address)
);
