// width-partitioned build
localparam RQ_SPLIT = 1;
