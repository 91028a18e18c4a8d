module fme_decision_tree
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         decision_tree_start,
    input  cost_t [      NODE_COUNT-1:0] decision_tree_leaf,
    input  logic  [      NODE_COUNT-1:0] decision_tree_homogeneous,
    output logic                         tree_decision_done,
    output logic  [INNER_NODE_COUNT-1:0] tree_decision_leaf_ok
);

  localparam int CHILD_COUNT = 4;

  typedef enum logic [1:0] {
    TREE_IDLE,
    TREE_RUN,
    TREE_DRAIN
  } tree_state_e;

  tree_state_e                        tree_state_q;
  node_t                              tree_node_q;
  logic                               tree_issue;
  logic                               tree_pipe_busy;
  cost_t       [INNER_NODE_COUNT-1:0] tree_cost_q;
  logic        [INNER_NODE_COUNT-1:0] tree_leaf_ok_q;
  cost_t       [       NODE_SPAN-1:0] tree_cost;
  cost_t       [       NODE_SPAN-1:0] tree_leaf;
  logic        [       NODE_SPAN-1:0] tree_homogeneous;

  // stage 1, children costs
  logic                               tree_valid_s1_q;
  node_t                              tree_node_s1_q;
  cost_t       [     CHILD_COUNT-1:0] tree_child_s1_q;

  // stage 2, pair sums
  logic                               tree_valid_s2_q;
  node_t                              tree_node_s2_q;
  cost_t       [                 1:0] tree_pair_s2_q;

  // stage 3, children sum
  logic                               tree_valid_s3_q;
  node_t                              tree_node_s3_q;
  cost_t                              tree_children_s3_q;

  // tree cost of every node, 8x8 nodes at their leaf cost
  // The tables are padded to a power of two, so no read can pass their end.
  always_comb begin
    tree_leaf = '0;
    tree_leaf[NODE_COUNT-1:0] = decision_tree_leaf;
    tree_homogeneous = NODE_SPAN'(decision_tree_homogeneous);
    tree_cost = tree_leaf;
    for (int node = 0; node < INNER_NODE_COUNT; node++) begin
      tree_cost[node] = tree_cost_q[node];
    end
  end

  // Node 4 reads nodes 17 to 20 and node 0 reads nodes 1 to 4, so the pipeline is
  // drained before each of them to let the children's costs land.
  assign tree_pipe_busy = tree_valid_s1_q || tree_valid_s2_q || tree_valid_s3_q;
  assign tree_issue = (tree_state_q == TREE_RUN) &&
      !(tree_pipe_busy && (tree_node_q == node_t'(NODE_BASE_16 - 1) || tree_node_q == '0));
  assign tree_decision_done = (tree_state_q == TREE_DRAIN) && !tree_pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_state_q <= TREE_IDLE;
      tree_node_q  <= '0;
    end else begin
      case (tree_state_q)
        TREE_IDLE: begin
          tree_node_q <= node_t'(INNER_NODE_COUNT - 1);
          if (decision_tree_start) begin
            tree_state_q <= TREE_RUN;
          end
        end
        TREE_RUN: begin
          if (tree_issue) begin
            tree_node_q <= tree_node_q - 1'b1;
            if (tree_node_q == '0) begin
              tree_state_q <= TREE_DRAIN;
            end
          end
        end
        TREE_DRAIN: begin
          if (!tree_pipe_busy) begin
            tree_state_q <= TREE_IDLE;
          end
        end
        default: tree_state_q <= TREE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s1_q <= 1'b0;
      tree_valid_s2_q <= 1'b0;
      tree_valid_s3_q <= 1'b0;
    end else begin
      tree_valid_s1_q <= tree_issue;
      tree_valid_s2_q <= tree_valid_s1_q;
      tree_valid_s3_q <= tree_valid_s2_q;
    end
  end

  // stage 1, children at the next level
  always_ff @(posedge clk) begin
    if (tree_issue) begin
      node_t child;
      child = level_base(node_level(tree_node_q) + 1'b1) + node_t'({node_z(tree_node_q), 2'b00});
      for (int index = 0; index < CHILD_COUNT; index++) begin
        tree_child_s1_q[index] <= tree_cost[child+node_t'(index)];
      end
      tree_node_s1_q <= tree_node_q;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (tree_valid_s1_q) begin
      tree_pair_s2_q[0] <= tree_child_s1_q[0] + tree_child_s1_q[1];
      tree_pair_s2_q[1] <= tree_child_s1_q[2] + tree_child_s1_q[3];
      tree_node_s2_q    <= tree_node_s1_q;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (tree_valid_s2_q) begin
      tree_children_s3_q <= tree_pair_s2_q[0] + tree_pair_s2_q[1];
      tree_node_s3_q     <= tree_node_s2_q;
    end
  end

  // stage 4, tree cost and leaf test
  always_ff @(posedge clk) begin
    if (tree_valid_s3_q) begin
      logic  leaf_ok;
      cost_t leaf;
      leaf    = tree_leaf[tree_node_s3_q];
      leaf_ok = (leaf <= tree_children_s3_q);
      tree_leaf_ok_q[tree_node_s3_q[4:0]] <= leaf_ok;
      tree_cost_q[tree_node_s3_q[4:0]] <=
          (tree_homogeneous[tree_node_s3_q] || leaf_ok) ? leaf : tree_children_s3_q;
    end
  end

  assign tree_decision_leaf_ok = tree_leaf_ok_q;

endmodule
