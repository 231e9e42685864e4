// Shape of the four-way trees of the tile array

// We include this inside the body of every module that builds or sizes a
// tree, because a Verilog-2005 constant function must belong to the module
// that calls it, and leave out the include guard for the same reason.
//
// Lint inlines a small tree into the array, where its copies of these
// functions meet the array's own and are reported as hiding them. We waive
// that warning for this file alone.
/* verilator lint_off VARHIDDEN */

// Register levels, ceil(log4(count)) and at least one
function integer tree_levels;
  input integer count;
  integer span;
  begin
    tree_levels = 1;
    span = 4;
    while (span < count) begin
      tree_levels = tree_levels + 1;
      span = span * 4;
    end
  end
endfunction

// Nodes on one level, level 0 being the leaves
function integer node_count;
  input integer count;
  input integer level;
  begin
    node_count = (count + (1 << (2 * level)) - 1) >> (2 * level);
  end
endfunction

// First node of a level, counting from level 1
function integer node_offset;
  input integer count;
  input integer level;
  integer index;
  begin
    node_offset = 0;
    for (index = 1; index < level; index = index + 1) begin
      node_offset = node_offset + node_count(count, index);
    end
  end
endfunction

// Nodes of the whole tree
function integer tree_nodes;
  input integer count;
  begin
    tree_nodes = node_offset(count, tree_levels(count) + 1);
  end
endfunction

/* verilator lint_on VARHIDDEN */
