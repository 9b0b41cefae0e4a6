// Ideal-stack level helpers shared by the return-stack proof's checkers

function automatic has_push;
  input [OP_W-1:0] op;
  begin
    has_push = op == RQ_FE_RAS_PUSH || op == RQ_FE_RAS_POPPUSH;
  end
endfunction

function automatic in_range;
  input signed [DEPTH_W-1:0] depth;
  begin
    in_range = depth >= 0 && depth < RAS_ENTRIES;
  end
endfunction

function automatic signed [DEPTH_W-1:0] step;
  input [OP_W-1:0] op;
  input signed [DEPTH_W-1:0] depth;
  begin
    case (op)
      RQ_FE_RAS_PUSH: step = depth + 1;
      RQ_FE_RAS_POP: step = depth - 1;
      default: step = depth;
    endcase
  end
endfunction

// A push writes the level above, a pop then push the top level. Levels
// outside the stack are not kept.
function automatic [LEVELS_W-1:0] write_levels;
  input [OP_W-1:0] op;
  input [VPC_W-1:0] addr;
  input [LEVELS_W-1:0] levels;
  input signed [DEPTH_W-1:0] depth;
  reg signed [DEPTH_W-1:0] level;
  integer i;
  begin
    write_levels = levels;
    level = op == RQ_FE_RAS_PUSH ? depth + 1 : depth;
    for (i = 0; i < RAS_ENTRIES; i = i + 1)
      if (has_push(op) && level == i) write_levels[i*VPC_W+:VPC_W] = addr;
  end
endfunction

function automatic [VPC_W-1:0] level_addr;
  input [LEVELS_W-1:0] levels;
  input signed [DEPTH_W-1:0] depth;
  integer i;
  begin
    level_addr = {VPC_W{1'b0}};
    for (i = 0; i < RAS_ENTRIES; i = i + 1) if (depth == i) level_addr = levels[i*VPC_W+:VPC_W];
  end
endfunction
