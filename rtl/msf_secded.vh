// SECDED code construction

// Count Hamming check bits
function integer secded_hamming_w;
  input integer data_w;
  integer check_w;
  begin
    check_w = 1;
    while ((1 << check_w) < data_w + check_w + 1) begin
      check_w = check_w + 1;
    end
    secded_hamming_w = check_w;
  end
endfunction

// Find the code position of a data bit, skipping powers of two
function integer secded_data_pos;
  input integer data_index;
  integer position;
  integer count;
  begin
    position = 3;
    count = 0;
    while (count < data_index) begin
      position = position + 1;
      if ((position & (position - 1)) != 0) begin
        count = count + 1;
      end
    end
    secded_data_pos = position;
  end
endfunction
