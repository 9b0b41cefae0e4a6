// full-tag build
localparam RQ_SPLIT = 0;
