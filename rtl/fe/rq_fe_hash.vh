// Index and tag hashes of the predictor arrays, included inside a module body.
// A chunk address is the PC without its four offset bits, zero-extended to
// 48 bits. History bit 0 is the newest.

function [15:0] rq_fe_fold;
  input [63:0] hist;
  input integer length;
  input integer width;
  integer bit_idx;
  integer pos;
  begin
    rq_fe_fold = 16'd0;
    pos = 0;
    for (bit_idx = 0; bit_idx < 64; bit_idx = bit_idx + 1) begin
      if (bit_idx < length) begin
        rq_fe_fold[pos] = rq_fe_fold[pos] ^ hist[bit_idx];
        pos = (pos == width - 1) ? 0 : pos + 1;
      end
    end
  end
endfunction

// base table row
function [15:0] rq_fe_t0_index;
  input [47:0] chunk;
  input integer width;
  integer b;
  begin
    rq_fe_t0_index = 16'd0;
    for (b = 0; b < width; b = b + 1) begin
      rq_fe_t0_index[b] = chunk[b] ^ chunk[b+width];
    end
  end
endfunction

// tagged table row
function [15:0] rq_fe_tage_index;
  input [47:0] chunk;
  input [63:0] hist;
  input integer length;
  input integer width;
  reg [15:0] folded;
  integer b;
  begin
    folded = rq_fe_fold(hist, length, width);
    rq_fe_tage_index = 16'd0;
    for (b = 0; b < width; b = b + 1) begin
      rq_fe_tage_index[b] = chunk[b] ^ chunk[b+width] ^ folded[b];
    end
  end
endfunction

// tagged table tag
function [15:0] rq_fe_tage_tag;
  input [47:0] chunk;
  input [63:0] hist;
  input integer length;
  input integer width;
  reg [15:0] folded;
  reg [15:0] folded_short;
  integer b;
  begin
    folded = rq_fe_fold(hist, length, width);
    folded_short = rq_fe_fold(hist, length, width - 1);
    rq_fe_tage_tag = 16'd0;
    for (b = 0; b < width; b = b + 1) begin
      rq_fe_tage_tag[b] = chunk[b+16] ^ folded[b] ^ ((b > 0) ? folded_short[b-1] : 1'b0);
    end
  end
endfunction

// BTB set and tag
function [15:0] rq_fe_btb_index;
  input [47:0] chunk;
  input integer width;
  integer b;
  begin
    rq_fe_btb_index = 16'd0;
    for (b = 0; b < width; b = b + 1) begin
      rq_fe_btb_index[b] = chunk[b];
    end
  end
endfunction

function [15:0] rq_fe_btb_tag;
  input [47:0] chunk;
  input integer set_width;
  integer b;
  begin
    rq_fe_btb_tag = 16'd0;
    for (b = 0; b < 12; b = b + 1) begin
      rq_fe_btb_tag[b] = chunk[set_width+b] ^ chunk[set_width+12+b];
    end
  end
endfunction
