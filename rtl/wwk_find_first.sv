// Lowest set bit of a vector, found by a binary tree.
module wwk_find_first #(
    parameter int unsigned Width = 17
) (
    input  logic [Width-1:0] vector_i,
    output logic [Width-1:0] onehot_o,
    output logic             found_o
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Leaves = 2 ** Levels;

  // GROUP TREE
  // Level l holds one bit per aligned group of 2^l positions, set when the group has a set bit.
  for (genvar level = 0; level <= Levels; level++) begin : gen_level
    localparam int unsigned Nodes = Leaves >> level;

    logic [Nodes-1:0] any;

    if (level == 0 && Nodes == Width) begin : gen_leaves
      assign any = vector_i;
    end else if (level == 0) begin : gen_padded_leaves
      assign any = {{(Nodes - Width) {1'b0}}, vector_i};
    end else begin : gen_nodes
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        assign any[node] = gen_level[level-1].any[2*node] | gen_level[level-1].any[2*node+1];
      end
    end
  end

  assign found_o = gen_level[Levels].any[0];

  // ONE-HOT RESULT
  // A bit survives unless the left sibling of one of its enclosing groups holds a set bit.
  for (genvar position = 0; position < Width; position++) begin : gen_onehot
    logic [Levels:0] blocked;

    assign blocked[0] = 1'b0;
    for (genvar level = 0; level < Levels; level++) begin : gen_block
      if (((position >> level) & 1) == 1) begin : gen_right
        assign blocked[level+1] = blocked[level] | gen_level[level].any[(position>>level)-1];
      end else begin : gen_left
        assign blocked[level+1] = blocked[level];
      end
    end

    assign onehot_o[position] = vector_i[position] & ~blocked[Levels];
  end

endmodule
