// SECDED code construction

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
