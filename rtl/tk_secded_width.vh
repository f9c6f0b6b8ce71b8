// SEC-DED check width

// Return r + 1 for the least r with 2**r >= data_w + r + 1
function integer tk_secded_chk_w(input integer data_w);
  integer r;
  begin
    tk_secded_chk_w = 0;
    for (r = 15; r >= 1; r = r - 1) begin
      if ((1 << r) >= data_w + r + 1) begin
        tk_secded_chk_w = r + 1;
      end
    end
  end
endfunction
