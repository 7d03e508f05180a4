// ============================================================================
// cvh_secded_w.vh
// Check width of a SECDED code
// ============================================================================

// Included inside module bodies, so there is no include guard.
function integer cvh_secded_check_w(input integer data_w);
  integer r;
  begin
    r = 1;
    while ((1 << r) < data_w + r + 1) r = r + 1;
    cvh_secded_check_w = r + 1;
  end
endfunction
