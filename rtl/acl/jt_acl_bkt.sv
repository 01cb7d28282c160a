// Bucket row: way memories, one matcher per way and the best-of-ways select.
module jt_acl_bkt
  import jt_acl_pkg::*;
#(
    parameter int WAYS   = 8,
    parameter int ROWS   = 2048,
    // The stage numbers follow the levels, the logic does not.
    /* verilator lint_off UNUSEDPARAM */
    parameter int LEVELS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // S4L+4
    // Past the leaf, the walk is reduced to its miss result. Staged bits
    // above a rule are ignored.
    input slot_t               lvl_bkt_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_t               lvl_bkt_walk,
    input logic  [STAGE_W-1:0] csr_bkt_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // S4L+9
    output slot_t       bkt_res_slot,
    output walk_t       bkt_res_walk,
    output candidate_t  bkt_res_candidate,
    output completion_t bkt_csr_completion
);

  localparam int ROW_BITS = index_bits(ROWS);
  localparam int PAIRS = (WAYS + 1) / 2;
  localparam int WAY_BITS = index_bits(WAYS);

  // Stages after home, counted in unheld edges
  localparam int READ_STAGES = RAM_DELAY;

  typedef struct packed {
    logic                use_global;
    logic [RESULT_W-1:0] default_result;
  } miss_t;

  typedef struct packed {
    logic                   leaf;      // a lookup reading the row
    logic [MAX_WAYS-1:0]    way_mask;
    logic                   read;      // a bucket read command
    logic [WAY_INDEX_W-1:0] way;
  } access_t;

  logic                         hold;
  // A leaf ignores the bits above its way mask.
  /* verilator lint_off UNUSEDSIGNAL */
  leaf_t                        home_leaf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         home_lookup;
  logic                         home_command;
  logic                         home_write;
  logic                         home_read;
  logic       [WAY_INDEX_W-1:0] home_way;
  logic       [   ROW_BITS-1:0] home_row;
  access_t                      home_access;
  miss_t                        home_miss;

  logic       [       WAYS-1:0] way_read;
  logic       [       WAYS-1:0] way_write;
  logic       [       WAYS-1:0] way_admitted;
  logic       [       WAYS-1:0] way_match;
  rule_t                        way_rule     [           WAYS];
  candidate_t                   way_candidate[           WAYS];
  candidate_t                   pair_best    [          PAIRS];
  candidate_t                   row_best;

  slot_t                        slot_r       [1:READ_STAGES+1];
  miss_t                        miss_r       [1:READ_STAGES+1];
  access_t                      access_r     [  1:READ_STAGES];
  candidate_t                   pair_best_r4 [          PAIRS];
  miss_t                        res_miss_r5;

  assign hold = down_acl_hold;

  // HOME STAGE DECODE
  // A lookup reads every way at the leaf's row, a command reads or writes
  // its own way. Rows wrap at the build's row count.
  assign home_leaf = leaf_t'(lvl_bkt_walk.entry);
  assign home_lookup = (lvl_bkt_slot.kind == SLOT_LOOKUP) && (home_leaf.kind == KIND_LEAF);
  assign home_command = (lvl_bkt_slot.kind == SLOT_COMMAND) &&
      (lvl_bkt_slot.command.target == TABLE_BUCKET);
  assign home_write = home_command && !lvl_bkt_slot.command.read;
  assign home_read = home_command && lvl_bkt_slot.command.read;
  assign home_way = lvl_bkt_slot.command.index[WAY_INDEX_W-1:0];
  assign home_row = home_lookup ? home_leaf.row[ROW_BITS-1:0] :
      lvl_bkt_slot.command.index[WAY_INDEX_W+:ROW_BITS];

  assign home_access = '{
          leaf: home_lookup,
          way_mask: home_leaf.way_mask,
          read: home_read,
          way: home_way
      };
  assign home_miss = '{
          use_global: lvl_bkt_walk.use_global,
          default_result: lvl_bkt_walk.default_result
      };

  // WAY MEMORIES
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [RULE_W-1:0] read_data;

    // The wrapper takes a write under hold, so the write is qualified here.
    assign way_read[way]  = home_lookup || (home_read && (home_way == WAY_INDEX_W'(way)));
    assign way_write[way] = home_write && (home_way == WAY_INDEX_W'(way)) && !hold;

    jt_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(RULE_W)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .hold        (hold),
        .read_enable (way_read[way]),
        .write_enable(way_write[way]),
        .address     (home_row),
        .write_data  (csr_bkt_data[RULE_W-1:0]),
        .read_data   (read_data)
    );

    assign way_rule[way] = rule_t'(read_data);

    // MATCH
    jt_acl_match u_match (
        .rule (way_rule[way]),
        .key  (slot_r[READ_STAGES].key),
        .match(way_match[way])
    );

    assign way_admitted[way] = access_r[READ_STAGES].leaf && access_r[READ_STAGES].way_mask[way];

    // Fields of a way that does not take part are forced to zero, so that
    // unwritten rows never reach the select.
    always_comb begin
      way_candidate[way] = '0;
      if (way_admitted[way] && way_rule[way].valid && way_match[way]) begin
        way_candidate[way].valid = 1'b1;
        way_candidate[way].rule_priority = way_rule[way].rule_priority;
        way_candidate[way].rule_id = way_rule[way].rule_id;
      end
    end
  end

  // SELECT
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    candidate_t members[2];

    assign members[0] = way_candidate[2*pair];
    if (2 * pair + 1 < WAYS) begin : g_two
      assign members[1] = way_candidate[2*pair+1];
    end else begin : g_one
      assign members[1] = '0;
    end

    jt_acl_best #(
        .N(2)
    ) u_best (
        .candidates(members),
        .best      (pair_best[pair])
    );
  end

  jt_acl_best #(
      .N(PAIRS)
  ) u_row_best (
      .candidates(pair_best_r4),
      .best      (row_best)
  );

  // SLOT PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= READ_STAGES + 1; stage++) begin
        slot_r[stage] <= '0;
        miss_r[stage] <= '0;
      end
      for (int stage = 1; stage <= READ_STAGES; stage++) begin
        access_r[stage] <= '0;
      end
    end else if (!hold) begin
      slot_r[1]   <= lvl_bkt_slot;
      miss_r[1]   <= home_miss;
      access_r[1] <= home_access;
      for (int stage = 2; stage <= READ_STAGES + 1; stage++) begin
        slot_r[stage] <= slot_r[stage-1];
        miss_r[stage] <= miss_r[stage-1];
      end
      for (int stage = 2; stage <= READ_STAGES; stage++) begin
        access_r[stage] <= access_r[stage-1];
      end
    end
  end

  // CANDIDATE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_best_r4[pair] <= '0;
      end
    end else if (!hold) begin
      pair_best_r4 <= pair_best;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_res_slot      <= '0;
      res_miss_r5       <= '0;
      bkt_res_candidate <= '0;
    end else if (!hold) begin
      bkt_res_slot      <= slot_r[READ_STAGES+1];
      res_miss_r5       <= miss_r[READ_STAGES+1];
      bkt_res_candidate <= row_best;
    end
  end

  // The tree entry and child address end at the row read.
  assign bkt_res_walk = '{
          use_global: res_miss_r5.use_global,
          default_result: res_miss_r5.default_result,
          entry: '0,
          child: '0
      };

  // COMPLETION
  // A write completes at its home edge, a read when its way's data is
  // presented three unheld edges later.
  always_comb begin
    bkt_csr_completion = '0;
    if (home_write && !hold) begin
      bkt_csr_completion.done = 1'b1;
    end
    if (access_r[READ_STAGES].read) begin
      bkt_csr_completion.done = !hold;
      bkt_csr_completion.data = STAGE_W'(way_rule[access_r[READ_STAGES].way[WAY_BITS-1:0]]);
    end
  end

endmodule
