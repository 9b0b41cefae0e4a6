// Four lowest set bits of a free vector, by a saturating prefix count.
module rq_stq_pick (
    rq_pick_free,
    rq_pick_index,
    rq_pick_hot,
    rq_pick_valid
);

  `include "rq_defs.vh"

  parameter WIDTH = 64;
  parameter INDEX_W = 6;

  localparam PICKS = 4;

  function integer ceil_log2;
    input integer value;
    integer shifted;
    begin
      ceil_log2 = 0;
      shifted   = value - 1;
      while (shifted > 0) begin
        ceil_log2 = ceil_log2 + 1;
        shifted   = shifted >> 1;
      end
    end
  endfunction

  localparam LEVELS = ceil_log2(WIDTH);

  input wire [WIDTH-1:0] rq_pick_free;
  output reg [PICKS*INDEX_W-1:0] rq_pick_index;
  output reg [PICKS*WIDTH-1:0] rq_pick_hot;
  output wire [PICKS-1:0] rq_pick_valid;

  // Counts are thermometer codes saturating at four: bit k means more than k.
  function [PICKS-1:0] sat_add;
    input [PICKS-1:0] a;
    input [PICKS-1:0] b;
    begin
      sat_add[0] = a[0] | b[0];
      sat_add[1] = a[1] | b[1] | (a[0] & b[0]);
      sat_add[2] = a[2] | b[2] | (a[1] & b[0]) | (a[0] & b[1]);
      sat_add[3] = a[3] | b[3] | (a[2] & b[0]) | (a[1] & b[1]) | (a[0] & b[2]);
    end
  endfunction

  // inclusive prefix count
  wire [PICKS*WIDTH-1:0] level[0:LEVELS];

  genvar entry;
  genvar step;
  generate
    for (entry = 0; entry < WIDTH; entry = entry + 1) begin : g_leaf
      assign level[0][entry*PICKS+:PICKS] = {{(PICKS - 1) {1'b0}}, rq_pick_free[entry]};
    end

    for (step = 0; step < LEVELS; step = step + 1) begin : g_level
      for (entry = 0; entry < WIDTH; entry = entry + 1) begin : g_node
        if (entry >= (1 << step)) begin : g_add
          assign level[step+1][entry*PICKS+:PICKS] = sat_add(
              level[step][entry*PICKS+:PICKS], level[step][(entry-(1<<step))*PICKS+:PICKS]
          );
        end else begin : g_pass
          assign level[step+1][entry*PICKS+:PICKS] = level[step][entry*PICKS+:PICKS];
        end
      end
    end
  endgenerate

  wire [PICKS*WIDTH-1:0] count = level[LEVELS];

  assign rq_pick_valid = count[(WIDTH-1)*PICKS+:PICKS];

  // select and encode
  reg [PICKS-1:0] below;
  reg [PICKS-1:0] hit;
  integer position;
  integer pick;

  always @* begin
    rq_pick_index = {PICKS * INDEX_W{1'b0}};
    rq_pick_hot   = {PICKS * WIDTH{1'b0}};
    for (position = 0; position < WIDTH; position = position + 1) begin
      if (position == 0) begin
        below = {PICKS{1'b0}};
      end else begin
        below = count[(position-1)*PICKS+:PICKS];
      end
      hit = below ^ {below[PICKS-2:0], 1'b1};
      for (pick = 0; pick < PICKS; pick = pick + 1) begin
        rq_pick_hot[pick*WIDTH+position] = rq_pick_free[position] & hit[pick];
        if (rq_pick_free[position] && hit[pick]) begin
          rq_pick_index[pick*INDEX_W+:INDEX_W] = rq_pick_index[pick*INDEX_W+:INDEX_W] |
              position[INDEX_W-1:0];
        end
      end
    end
  end

endmodule
