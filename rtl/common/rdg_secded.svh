// SEC-DED construction functions, included inside a module body

// Number of Hamming check bits r, the smallest with 2^r >= data width + r + 1
function automatic int unsigned rdg_secded_check_width(input int unsigned data_width);
  return (data_width <= 1) ? 2 : (data_width <= 4) ? 3 : (data_width <= 11) ? 4 :
         (data_width <= 26) ? 5 : (data_width <= 57) ? 6 : (data_width <= 120) ? 7 : 8;
endfunction

// Hamming position of data bit index (3, 5, 6, 7, 9, ...)
function automatic int unsigned rdg_secded_position(input int unsigned index);
  int unsigned position;
  int unsigned count;
  position = 3;
  count = 0;
  for (int unsigned candidate = 3; candidate < 256; candidate++) begin
    if ((candidate & (candidate - 1)) != 0) begin
      if (count == index) begin
        position = candidate;
      end
      count++;
    end
  end
  return position;
endfunction

// Data bits covered by check bit j, as a mask over the data
function automatic logic [127:0] rdg_secded_cover(input int unsigned data_width,
                                                  input int unsigned j);
  logic [127:0] mask;
  int unsigned index;
  mask  = '0;
  index = 0;
  for (int unsigned position = 3; position < 256; position++) begin
    if ((position & (position - 1)) != 0 && index < data_width) begin
      mask[index] = |(position & (1 << j));
      index++;
    end
  end
  return mask;
endfunction

// Code word of up to 64 data bits, laid out as {parity, check, data} in the low bits
function automatic logic [71:0] rdg_secded_encode(input logic [63:0] data,
                                                  input int unsigned data_width);
  logic [71:0] code;
  logic [63:0] used;
  logic [63:0] mask;
  int unsigned check_width;
  check_width = rdg_secded_check_width(data_width);
  used = '0;
  for (int unsigned index = 0; index < 64; index++) begin
    used[index] = (index < data_width) ? data[index] : 1'b0;
  end
  code = 72'(used);
  for (int unsigned j = 0; j < 7; j++) begin
    if (j < check_width) begin
      mask = 64'(rdg_secded_cover(data_width, j));
      code[data_width+j] = ^(used & mask);
    end
  end
  code[data_width+check_width] = ^code;
  return code;
endfunction
