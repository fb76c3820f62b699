module dpq_sched_order
  import dpq_pkg::*;
  import dpq_sched_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES  = 16,
    localparam int unsigned QUEUE_SEL_W = $clog2(NUM_QUEUES),
    localparam int unsigned LEVELS      = $clog2(NUM_QUEUES)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [ NUM_QUEUES-1:0][WEIGHT_W-1:0] weight,
    input  logic        [ NUM_QUEUES-1:0]               eligible,
    input  logic        [ NUM_QUEUES-1:0]               pending,
    input  logic        [ NUM_QUEUES-1:0]               contender,
    input  logic        [ NUM_QUEUES-1:0][WEIGHT_W-1:0] key_weight,
    input  logic        [ NUM_QUEUES-1:0]               pass,
    input  logic        [ NUM_QUEUES-1:0]               in_debt,
    input  logic signed [  BALANCE_W-1:0]               balance    [NUM_QUEUES],
    input  logic        [QUEUE_SEL_W-1:0]               pointer,
    input  logic                                        head_load,
    input  logic        [QUEUE_SEL_W-1:0]               head_queue,
    input  logic        [   CHARGE_W-1:0]               head_charge,
    output logic                                        found,
    output logic        [QUEUE_SEL_W-1:0]               pick,
    output logic                                        pick_ready,
    output logic                                        rotation,
    output logic        [ NUM_QUEUES-1:0]               waiting,
    output logic                                        refill_due
);

  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned HALF_W = CHARGE_W - 1 + SHARE_W;

  // half of each head's estimate in balance units, taken when the head arrives
  logic load_q;
  logic [QUEUE_SEL_W-1:0] load_queue_q;
  logic [CHARGE_W-2:0] load_half_q;
  logic [SHARE_W-1:0] load_share_q;
  logic [NUM_QUEUES-1:0][HALF_W-1:0] half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      load_queue_q <= '0;
      load_half_q <= '0;
      load_share_q <= '0;
      half_q <= '0;
    end else begin
      load_q <= head_load;
      if (head_load) begin
        load_queue_q <= head_queue;
        load_half_q  <= head_charge[CHARGE_W-1:1];
        load_share_q <= unit_share(weight[head_queue]);
      end
      if (load_q) half_q[load_queue_q] <= HALF_W'(load_half_q) * HALF_W'(load_share_q);
    end
  end

  // registered view of the queues
  logic [NUM_QUEUES-1:0] eligible_q;
  logic [NUM_QUEUES-1:0] pending_q;
  logic [NUM_QUEUES-1:0] contender_q;
  logic [NUM_QUEUES-1:0][WEIGHT_W-1:0] key_weight_q;
  logic [NUM_QUEUES-1:0] pass_q;
  logic [NUM_QUEUES-1:0][ORDER_KEY_W-1:0] key_q;
  logic [NUM_QUEUES-1:0][QUEUE_SEL_W-1:0] rank_q;
  logic [NUM_QUEUES-1:0] in_debt_q;
  logic [NUM_QUEUES-1:0] stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q <= '0;
      pending_q <= '0;
      contender_q <= '0;
      key_weight_q <= '0;
      pass_q <= '0;
      key_q <= '0;
      rank_q <= '0;
      in_debt_q <= '0;
      stale_q <= '0;
    end else begin
      eligible_q   <= eligible;
      pending_q    <= pending;
      contender_q  <= contender;
      key_weight_q <= key_weight;
      pass_q       <= pass;
      in_debt_q    <= in_debt;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic signed [ORDER_KEY_W-1:0] key;
        stale_q[queue] <= load_q && load_queue_q == QUEUE_SEL_W'(queue);
        key = ORDER_KEY_W'(balance[queue]) - ORDER_KEY_W'(half_q[queue]);
        // offset binary, so that the tree compares unsigned
        key_q[queue] <= {~key[ORDER_KEY_W-1], key[ORDER_KEY_W-2:0]};
        rank_q[queue] <= (QUEUE_SEL_W'(queue) > pointer)
            ? QUEUE_SEL_W'(queue) - pointer - 1'b1
            : QUEUE_SEL_W'(QUEUE_SEL_W'(queue) + QUEUE_SEL_W'(NUM_QUEUES) - pointer - 1'b1);
      end
    end
  end

  // A pass holder waits only while no contender (eligible, or backlogged with its head not on
  // chip) carries a heavier key weight. While one waits, grants go round robin after the pointer
  // over the eligible queues out of debt and the waiting holders, and a holder still being
  // fetched is waited for. Every other queue then gets at most one turn before the holder.
  localparam int unsigned LEVEL_COUNT = 1 << WEIGHT_W;

  logic [LEVEL_COUNT-1:0] level_present;
  logic [LEVEL_COUNT-1:0] level_beaten;
  logic [NUM_QUEUES-1:0] outweighed;
  logic [NUM_QUEUES-1:0] pass_offer;
  logic [NUM_QUEUES-1:0] rotation_offer;
  logic rotation_q;
  logic [NUM_QUEUES-1:0] waiting_q;
  logic refill_due_q;
  logic rotation_found_q;
  logic [QUEUE_SEL_W-1:0] rotation_pick_q;

  always_comb begin
    level_present = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (contender_q[queue]) level_present[key_weight_q[queue]] = 1'b1;
    end
    level_beaten = '0;
    for (int level = LEVEL_COUNT - 2; level >= 0; level--) begin
      level_beaten[level] = level_beaten[level+1] | level_present[level+1];
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      outweighed[queue] = level_beaten[key_weight_q[queue]];
    end
  end

  assign pass_offer = (eligible_q | pending_q) & pass_q & ~outweighed;
  assign rotation_offer = (eligible_q & ~in_debt_q) | pass_offer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotation_q <= 1'b0;
      waiting_q <= '0;
      refill_due_q <= 1'b0;
      rotation_found_q <= 1'b0;
      rotation_pick_q <= '0;
    end else begin
      rotation_q <= pass_offer != '0;
      waiting_q <= pass_offer;
      refill_due_q <= eligible_q != '0 && (eligible_q & ~in_debt_q & ~pass_offer) == '0;
      rotation_found_q <= rotation_offer != '0;
      rotation_pick_q <= QUEUE_SEL_W'(onehot_index(
          first_after(MAX_QUEUES'(rotation_offer), QUEUE_W'(pointer))
      ));
    end
  end

  // otherwise the largest key among the eligible queues, equal keys to the lowest rank. Node 1
  // is the root, node n has children 2n and 2n+1, and every level is registered, so the root
  // holds the winner over the leaves of LEVELS cycles before. A head is left out of the leaves
  // for the one cycle in which it is eligible but its key still has the half of the head before.
  typedef struct packed {
    logic                   valid;
    logic [ORDER_KEY_W-1:0] key;
    logic [QUEUE_SEL_W-1:0] rank;
    logic [QUEUE_SEL_W-1:0] index;
  } node_t;

  node_t node[1:2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_QUEUES) begin : g_queue
      assign node[LEAVES+leaf] = '{
              valid: eligible_q[leaf] && !stale_q[leaf],
              key: key_q[leaf],
              rank: rank_q[leaf],
              index: QUEUE_SEL_W'(leaf)
          };
    end else begin : g_pad
      assign node[LEAVES+leaf] = '0;
    end
  end

  for (genvar inner = 1; inner < LEAVES; inner++) begin : g_node
    node_t left;
    node_t right;
    node_t winner;
    assign left = node[2*inner];
    assign right = node[2*inner+1];
    assign winner = (left.valid && (!right.valid || left.key > right.key
        || (left.key == right.key && left.rank < right.rank))) ? left : right;
    always_ff @(posedge clk) begin
      if (!rst_n) node[inner] <= '0;
      else node[inner] <= winner;
    end
  end

  logic tree_found;
  logic [QUEUE_SEL_W-1:0] tree_pick;

  assign tree_found = node[1].valid;
  assign tree_pick = node[1].index;

  assign found = rotation_q ? rotation_found_q : tree_found;
  assign pick = rotation_q ? rotation_pick_q : tree_pick;
  assign rotation = rotation_q;
  assign pick_ready = eligible_q[pick];

  // a waiting holder is granted whatever its balance, so its debt does not hold a refill back
  assign refill_due = refill_due_q;
  assign waiting = waiting_q;

  // every estimate is even
  logic unused_order;
  assign unused_order = head_charge[0];

endmodule
